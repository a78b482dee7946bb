// Assertions on the lane lock and the align RAM writes of eb_align
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// The checkers of the align unit and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_align_lock_checker (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   ports_open,
    input logic                   sync,
    input logic [            1:0] state,
    input logic [`EB_PHASE_W-1:0] skew,
    input logic [`EB_PHASE_W-1:0] channel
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

  localparam logic [1:0] UNLOCKED = 2'd0;
  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCKED = 2'd2;

  a_state_legal :
  assert property (@(posedge clk) state != 2'd3)
  else $error("eb_align: illegal lock state");

  a_unlocked_before_sync :
  assert property (@(posedge clk) !sync |=> state == UNLOCKED)
  else $error("eb_align: lane left UNLOCKED before sync");

  // LOCKED is reached only through CHECK
  a_locked_from_check :
  assert property (@(posedge clk) state == LOCKED && $past(
      state
  ) != LOCKED |-> $past(
      state
  ) == CHECK)
  else $error("eb_align: LOCKED without CHECK");

  a_check_from_unlocked :
  assert property (@(posedge clk) state == CHECK && $past(
      state
  ) != CHECK |-> $past(
      state
  ) == UNLOCKED)
  else $error("eb_align: CHECK entered from %0d", $past(state));

  a_skew_range :
  assert property (@(posedge clk) skew < `EB_PHASES && channel < `EB_CHANNELS_PER_SLICE)
  else $error("eb_align: skew or channel count out of range");

endmodule

module eb_align_checker (
    input logic            clk,
    input logic            unit_rst_n,
    input logic            ports_open,
    input logic            write_en,
    input logic [     1:0] lock_state,
    input logic [     4:0] write_slot,
    input logic [     4:0] due_slot,
    input logic            slot_due,
    input logic [4*32-1:0] written
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // words are written only by a LOCKED lane
  a_write_locked :
  assert property (@(posedge clk) write_en |-> lock_state == 2'd2)
  else $error("eb_align: align RAM write while not LOCKED");

  // a slot is never written in the cycle in which its crossing comes due
  a_write_not_due :
  assert property (@(posedge clk) write_en && slot_due |-> write_slot != due_slot)
  else $error("eb_align: write to slot %0d as it comes due", write_slot);

  // per-slot counts stay within the 15 channels
  genvar slot;
  for (slot = 0; slot < 32; slot++) begin : g_slot
    a_count_range :
    assert property (@(posedge clk) written[slot*4+:4] <= `EB_CHANNELS_PER_SLICE)
    else $error("eb_align: slot %0d count out of range", slot);
  end

endmodule

bind eb_align_lock eb_align_lock_checker u_lock_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .sync      (sync_reg),
    .state     (state_reg),
    .skew      (skew_reg),
    .channel   (channel_reg)
);

bind eb_align eb_align_checker u_align_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .write_en  (write_en_reg),
    .lock_state(lock_state),
    .write_slot(write_slot_reg),
    .due_slot  (due_slot),
    .slot_due  (slot_due),
    .written   (written_reg)
);
