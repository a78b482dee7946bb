// Assertions on eb_timing and its accept FIFO and test-pulse sequencer
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// The checkers of the timing unit and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_timing_checker (
    input logic                      clk,
    input logic                      unit_rst_n,
    input logic                      ports_open,
    input logic                      bcr_strobe,
    input logic                      sync,
    input logic [   `EB_PHASE_W-1:0] phase,
    input logic [`EB_CROSSING_W-1:0] crossing,
    input logic [`EB_CROSSING_W-1:0] orbit_last,
    input logic [   `EB_INDEX_W-1:0] index,
    input logic                      tp_fire,
    input logic                      commit_now,
    input logic                      commit_holdoff,
    input logic                      write_hold,
    input logic                      pattern_busy
);

  // Checks start once the reset has reached the unit. In the chip the ports
  // stay closed until rst_n has passed the tree, whatever the start state,
  // and a unit testbench resets the unit from its first cycle.
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // A disable condition is read with current values, and the reset register
  // has already taken its next value when a property is evaluated, so the
  // sampled value is used. The formatter would break the line apart.
  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  wire first_bcr = bcr_strobe && !sync;

  // no shadow write may complete in the cycle that decides a commit
  a_commit_holds_writes :
  assert property (@(posedge clk) commit_now |-> write_hold)
  else $error("eb_timing: commit decided while shadow writes are open");

  // the phase counts 0 to 14 and only the first BCR moves it
  a_phase_range :
  assert property (@(posedge clk) phase < `EB_PHASES)
  else $error("eb_timing: phase %0d out of range", phase);

  a_phase_step :
  assert property (@(posedge clk) $past(
      rst_n
  ) && !$past(
      first_bcr
  ) |-> phase == (($past(
      phase
  ) == `EB_PHASES - 1) ? 0 : $past(
      phase
  ) + 1))
  else $error("eb_timing: phase stepped from %0d to %0d", $past(phase), phase);

  a_first_bcr_phase :
  assert property (@(posedge clk) first_bcr |=> phase == 0 && crossing == 0)
  else $error("eb_timing: first BCR did not start crossing 0");

  // crossing inside the orbit, index one step per crossing
  a_crossing_range :
  assert property (@(posedge clk) crossing <= orbit_last)
  else $error("eb_timing: crossing %0d past orbit end %0d", crossing, orbit_last);

  a_index_step :
  assert property (@(posedge clk) $past(
      rst_n
  ) |-> index == (phase == 0 ? $past(
      index
  ) + 1'b1 : $past(
      index
  )))
  else $error("eb_timing: index step wrong");

  // test pulse only at phase 0 and never twice in a row
  a_tp_phase :
  assert property (@(posedge clk) tp_fire |-> phase == 0)
  else $error("eb_timing: tp_fire outside phase 0");

  // commits only when the pattern copy is idle and outside the hold-off
  a_commit_quiet :
  assert property (@(posedge clk) commit_now |-> !pattern_busy && !commit_holdoff)
  else $error("eb_timing: commit during copy or hold-off");

endmodule

module eb_timing_set_checker (
    input logic                      clk,
    input logic                      unit_rst_n,
    input logic                      ports_open,
    input logic                      crossing_start,
    input logic                      to_zero,
    input logic                      commit_now,
    input logic                      realign,
    input logic                      length_change,
    input logic                      empty,
    input logic [`EB_POSITION_W-1:0] fill_position,
    input logic [  `EB_LIMITS_W-1:0] set_limits,
    input logic                      pattern_write,
    input logic [     `EB_SET_W-1:0] set,
    input logic                      settled,
    input logic                      sets_on,
    input logic                      restart,
    input logic                      input_mode,
    input logic                      oversampled
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  wire [`EB_POSITION_W-1:0] position = empty ? '0 : fill_position;

  // limits committed last, and those in force for the current crossing
  logic [`EB_LIMITS_W-1:0] committed_reg;
  logic [`EB_LIMITS_W-1:0] in_force_reg;
  logic written_reg;

  // input mode committed last, and the one in force for the current crossing
  logic mode_committed_reg;
  logic mode_in_force_reg;

  wire [`EB_LIMITS_W-1:0] in_force_next = commit_now ? set_limits : committed_reg;
  wire pattern_commit = commit_now && written_reg;
  wire disruption = crossing_start && to_zero && (realign || length_change || pattern_commit);
  wire restarts = crossing_start && to_zero && (realign || length_change ||
      (commit_now && set_limits != committed_reg) || (pattern_commit && in_force_next != '0));

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      committed_reg <= '0;
      in_force_reg <= '0;
      written_reg <= 1'b0;
      mode_committed_reg <= 1'b0;
      mode_in_force_reg <= 1'b0;
    end else begin
      if (commit_now) mode_committed_reg <= input_mode;
      if (crossing_start) mode_in_force_reg <= commit_now ? input_mode : mode_committed_reg;
      if (commit_now) committed_reg <= set_limits;
      if (crossing_start) in_force_reg <= in_force_next;
      if (commit_now) written_reg <= 1'b0;
      if (pattern_write) written_reg <= 1'b1;
    end
  end

  function automatic logic [`EB_SET_W-1:0] set_of(logic [`EB_POSITION_W-1:0] p,
                                                  logic [`EB_LIMITS_W-1:0] limits);
    if (p != 0 && p <= limits[`EB_LIMIT1]) return 2'd1;
    if (p != 0 && p <= limits[`EB_LIMIT2]) return 2'd2;
    if (p != 0 && p <= limits[`EB_LIMIT3]) return 2'd3;
    return 2'd0;
  endfunction

  // position 0 on an empty crossing, else one past the crossing before, up to 255
  a_position_reset :
  assert property (@(posedge clk) $past(!unit_rst_n) |-> position == (empty ? 0 : 1))
  else $error("eb_timing: position %0d in the first crossing after reset", position);

  a_position_step :
  assert property (@(posedge clk) $past(
      rst_n && crossing_start
  ) |-> position == (empty ? 0 : ($past(
      position
  ) == `EB_POSITION_MAX ? `EB_POSITION_MAX : $past(
      position
  ) + 1'b1)))
  else $error("eb_timing: position %0d after %0d", position, $past(position));

  // the set and the sets-on flag follow the limits in force
  a_set_map :
  assert property (@(posedge clk) set == set_of(position, in_force_reg))
  else $error("eb_timing: set %0d at position %0d", set, position);

  a_sets_on :
  assert property (@(posedge clk) sets_on == (in_force_reg != '0))
  else $error("eb_timing: sets-on flag wrong");

  a_mode :
  assert property (@(posedge clk) oversampled == mode_in_force_reg)
  else $error("eb_timing: oversampled bit %b, mode in force %b", oversampled, mode_in_force_reg);

  // every coefficient-set field holds for the whole crossing
  a_fields_stable :
  assert property (@(posedge clk) $past(
      rst_n
  ) && !$past(
      crossing_start
  ) |-> $stable(
      set
  ) && $stable(
      settled
  ) && $stable(
      sets_on
  ) && $stable(
      restart
  ) && $stable(
      oversampled
  ))
  else $error("eb_timing: coefficient-set field changed inside a crossing");

  // settled: never at a disruption, set by a crossing of position 0 or 255
  a_settled_reset :
  assert property (@(posedge clk) $past(!unit_rst_n) |-> !settled)
  else $error("eb_timing: settled in the first crossing after reset");

  a_settled_disruption :
  assert property (@(posedge clk) $past(disruption) |-> !settled)
  else $error("eb_timing: settled at a disruption boundary");

  a_settled_rise :
  assert property (@(posedge clk) $past(
      rst_n && crossing_start && !disruption
  ) |-> settled == $past(
      settled || position == 0 || position == `EB_POSITION_MAX
  ))
  else $error("eb_timing: settled flag stepped wrong");

  // restart of the positions for the correction
  a_restart :
  assert property (@(posedge clk) $past(rst_n && crossing_start) |-> restart == $past(restarts))
  else $error("eb_timing: restart bit wrong");

endmodule

module eb_timing_accept_checker (
    input logic       clk,
    input logic       unit_rst_n,
    input logic       ports_open,
    input logic [2:0] level,
    input logic       external_accept,
    input logic       internal_accept
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int DEPTH = 4;

  int level_after;
  assign level_after = int'(level) - int'(level != 0) + int'(external_accept) + int'(internal_accept);

  a_fifo_no_overflow :
  assert property (@(posedge clk) int'(level) <= DEPTH)
  else $error("eb_timing: accept FIFO overflow, level %0d", level);

  a_fifo_room :
  assert property (@(posedge clk) level_after <= DEPTH)
  else $error("eb_timing: accept FIFO would overflow");

endmodule

module eb_timing_tp_checker (
    input logic                      clk,
    input logic                      unit_rst_n,
    input logic                      ports_open,
    input logic                      fire,
    input logic                      tp_fire,
    input logic                      armed,
    input logic [              15:0] remaining_now,
    input logic                      to_zero,
    input logic                      commit,
    input logic [`EB_CROSSING_W-1:0] crossing,
    input logic [`EB_CROSSING_W-1:0] tp_crossing,
    input logic [               7:0] tp_delay,
    input logic                      internal_accept
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // one pulse per sequence step: every pulse uses up one remaining count
  a_fire_armed :
  assert property (@(posedge clk) fire |-> armed && remaining_now != 0)
  else $error("eb_timing: test pulse without a remaining step");

  a_fire_once :
  assert property (@(posedge clk) fire |=> tp_fire ##1 !tp_fire)
  else $error("eb_timing: tp_fire not a single pulse");

  // consecutive pulses of a sequence are at least one orbit apart
  a_fire_spacing :
  assert property (@(posedge clk) fire |=> !fire until to_zero)
  else $error("eb_timing: two test pulses inside one orbit");

  // Settings committed last. The commit crossing B and every later one take
  // them, and the pulse of B is decided in the cycle of the commit.
  logic [`EB_CROSSING_W-1:0] target_committed_reg;
  logic [               7:0] delay_committed_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      target_committed_reg <= '0;
      delay_committed_reg  <= '0;
    end else if (commit) begin
      target_committed_reg <= tp_crossing;
      delay_committed_reg  <= tp_delay;
    end
  end

  wire [`EB_CROSSING_W-1:0] target = commit ? tp_crossing : target_committed_reg;
  wire [7:0] delay = commit ? tp_delay : delay_committed_reg;
  wire [`EB_CROSSING_W-1:0] coming = to_zero ? '0 : crossing + 1'b1;

  a_fire_target :
  assert property (@(posedge clk) fire |-> coming == target)
  else $error("eb_timing: test pulse at crossing %0d, setting in force %0d", coming, target);

  a_fire_zero_delay :
  assert property (@(posedge clk) fire && delay == 0 |=> internal_accept)
  else $error("eb_timing: no accept with the pulse under delay 0");

endmodule

bind eb_timing eb_timing_checker u_timing_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .bcr_strobe    (bcr_strobe),
    .sync          (sync_reg),
    .phase         (phase_reg),
    .crossing      (crossing_reg),
    .orbit_last    (orbit_last_reg),
    .index         (index_reg),
    .tp_fire       (tp_fire),
    .commit_now    (commit_now),
    .commit_holdoff(holdoff_reg),
    .write_hold    (write_hold),
    .pattern_busy  (pattern_busy_int)
);

bind eb_timing_accept eb_timing_accept_checker u_accept_checker (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ports_open     (`EB_SVA_PORTS_OPEN),
    .level          (level_reg),
    .external_accept(external_accept),
    .internal_accept(internal_accept)
);

bind eb_timing_tp eb_timing_tp_checker u_tp_checker (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ports_open     (`EB_SVA_PORTS_OPEN),
    .fire           (fire),
    .tp_fire        (tp_fire),
    .armed          (armed),
    .remaining_now  (remaining_now),
    .to_zero        (to_zero),
    .commit         (commit),
    .crossing       (crossing),
    .tp_crossing    (tp_crossing),
    .tp_delay       (tp_delay),
    .internal_accept(internal_accept)
);

bind eb_timing eb_timing_set_checker u_set_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .crossing_start(crossing_start),
    .to_zero       (to_zero),
    .commit_now    (commit_now),
    .realign       (realign),
    .length_change (length_change),
    .empty         (empty),
    .fill_position (fill_position_reg),
    .set_limits    (set_limits),
    .pattern_write (pattern_write),
    .set           (tag_out[`EB_TAG_SET]),
    .settled       (tag_out[`EB_TAG_SETTLED]),
    .sets_on       (tag_out[`EB_TAG_SETS_ON]),
    .restart       (tag_out[`EB_TAG_RESTART]),
    .input_mode    (input_mode),
    .oversampled   (tag_out[`EB_TAG_OVERSAMPLED])
);
