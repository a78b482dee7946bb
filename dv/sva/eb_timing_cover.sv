// Cover points of the timing unit, its accept numbering and the bunch-pattern RAM
`include "eb_defs.vh"

// The cover modules of the timing unit and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_timing_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   phase_error,
    input logic                   crossing_error,
    input logic [`EB_PHASE_W-1:0] phase,
    input logic                   crossing_last,
    input logic                   holdoff,
    input logic                   bp_req_valid
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [`EB_PHASE_W-1:0] BLOCK_PHASE = 4'd8;

  // later BCRs out of phase and at the wrong crossing
  c_bcr_phase_error :
  cover property (@(posedge clk) disable iff (!rst_n) phase_error);

  c_bcr_crossing_error :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_error);

  // a bunch-pattern access held back for the bank swap at the orbit wrap
  c_pattern_held_at_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      bp_req_valid && crossing_last && phase >= BLOCK_PHASE && !holdoff);

endmodule

module eb_timing_accept_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   ecr,
    input logic                   external_accept,
    input logic                   internal_accept,
    input logic [`EB_EVENT_W-1:0] event_number
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // an ECR on its own after accepts of the current count
  c_ecr_between_accepts :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecr && !external_accept && !internal_accept && event_number != 0);

endmodule

module eb_timing_set_cover (
    input logic                      clk,
    input logic                      unit_rst_n,
    input logic                      crossing_start,
    input logic                      to_zero,
    input logic                      realign,
    input logic                      length_change,
    input logic                      pattern_commit,
    input logic                      limits_change,
    input logic                      sets_on_next,
    input logic                      empty,
    input logic [`EB_POSITION_W-1:0] fill_position,
    input logic [  `EB_LIMITS_W-1:0] limits,
    input logic [     `EB_SET_W-1:0] set,
    input logic                      settled
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [1:0] AFTER_RESET = 2'd0;
  localparam logic [1:0] AFTER_REALIGN = 2'd1;
  localparam logic [1:0] AFTER_LENGTH = 2'd2;
  localparam logic [1:0] AFTER_PATTERN = 2'd3;

  // The active limits load at the commit, so during a crossing they are the
  // limits in force for it.
  wire [`EB_POSITION_W-1:0] position = empty ? '0 : fill_position;
  wire [`EB_LIMIT_W-1:0] limit1 = limits[`EB_LIMIT1];
  wire [`EB_LIMIT_W-1:0] limit2 = limits[`EB_LIMIT2];
  wire [`EB_LIMIT_W-1:0] limit3 = limits[`EB_LIMIT3];

  // set of every crossing, taken in its first cycle
  logic start_reg;

  always_ff @(posedge clk) start_reg <= crossing_start;

  covergroup train_set_cg;
    set: coverpoint set {bins set[] = {[0 : 3]};}
  endgroup

  train_set_cg set_cover = new;

  always @(posedge clk) if (rst_n && start_reg) set_cover.sample();

  // positions at each nonzero limit, one past it, and held at 255
  c_position_at_limit1 :
  cover property (@(posedge clk) disable iff (!rst_n) limit1 != 0 && position == limit1);

  c_position_past_limit1 :
  cover property (@(posedge clk) disable iff (!rst_n)
      limit1 != 0 && limit1 != `EB_POSITION_MAX && position == limit1 + 1'b1);

  c_position_at_limit2 :
  cover property (@(posedge clk) disable iff (!rst_n) limit2 != 0 && position == limit2);

  c_position_past_limit2 :
  cover property (@(posedge clk) disable iff (!rst_n)
      limit2 != 0 && limit2 != `EB_POSITION_MAX && position == limit2 + 1'b1);

  c_position_at_limit3 :
  cover property (@(posedge clk) disable iff (!rst_n) limit3 != 0 && position == limit3);

  c_position_past_limit3 :
  cover property (@(posedge clk) disable iff (!rst_n)
      limit3 != 0 && limit3 != `EB_POSITION_MAX && position == limit3 + 1'b1);

  c_position_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      crossing_start && position == `EB_POSITION_MAX ##1 position == `EB_POSITION_MAX);

  // settled flag rising after each kind of disruption
  logic [1:0] disruption_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) disruption_reg <= AFTER_RESET;
    else if (crossing_start && to_zero && realign) disruption_reg <= AFTER_REALIGN;
    else if (crossing_start && length_change) disruption_reg <= AFTER_LENGTH;
    else if (crossing_start && pattern_commit) disruption_reg <= AFTER_PATTERN;
  end

  c_settled_after_reset :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      settled
  ) && disruption_reg == AFTER_RESET);

  c_settled_after_realign :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      settled
  ) && disruption_reg == AFTER_REALIGN);

  c_settled_after_length :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      settled
  ) && disruption_reg == AFTER_LENGTH);

  c_settled_after_pattern :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(
      settled
  ) && disruption_reg == AFTER_PATTERN);

  // restarts of the set map, by new limits and by a pattern commit alone
  c_restart_by_limits :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_start && limits_change);

  c_restart_by_pattern :
  cover property (@(posedge clk) disable iff (!rst_n)
      crossing_start && pattern_commit && sets_on_next && !limits_change);

endmodule

module eb_pattern_cover (
    input logic       clk,
    input logic       unit_rst_n,
    input logic [1:0] op_state,
    input logic       op_wants_port,
    input logic       op_grant,
    input logic       copy_grant,
    input logic       copy_writes,
    input logic [6:0] copy_addr
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [1:0] OP_WRITE = 2'd3;

  // software write into the shadow bank
  c_bank_write :
  cover property (@(posedge clk) disable iff (!rst_n) op_grant && op_state == OP_WRITE);

  // software access waiting for the RAM port
  c_grant_wait :
  cover property (@(posedge clk) disable iff (!rst_n) op_wants_port && !op_grant);

  // last word of a copy-back into the new shadow bank
  c_copy_back :
  cover property (@(posedge clk) disable iff (!rst_n) copy_grant && copy_writes && copy_addr == 7'd127);

endmodule

bind eb_timing eb_timing_cover u_timing_cover (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .phase_error   (phase_error_reg),
    .crossing_error(crossing_error_reg),
    .phase         (phase_reg),
    .crossing_last (crossing_last),
    .holdoff       (holdoff_reg),
    .bp_req_valid  (bp_req_valid)
);

bind eb_timing eb_timing_set_cover u_set_cover (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .crossing_start(crossing_start),
    .to_zero       (to_zero),
    .realign       (realign),
    .length_change (length_change),
    .pattern_commit(pattern_commit),
    .limits_change (limits_change),
    .sets_on_next  (sets_on_next),
    .empty         (empty),
    .fill_position (fill_position_reg),
    .limits        (limits_active_reg),
    .set           (tag_out[`EB_TAG_SET]),
    .settled       (tag_out[`EB_TAG_SETTLED])
);

bind eb_timing_accept eb_timing_accept_cover u_accept_cover (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ecr            (ecr),
    .external_accept(external_accept),
    .internal_accept(internal_accept),
    .event_number   (event_reg)
);

bind eb_pattern eb_pattern_cover u_pattern_cover (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .op_state     (op_state_reg),
    .op_wants_port(op_wants_port),
    .op_grant     (op_grant),
    .copy_grant   (copy_grant),
    .copy_writes  (copy_writes),
    .copy_addr    (copy_addr_reg)
);
