// Assertions on the spy and playback memories
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// The checkers of both memories and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_playback_checker (
    input logic clk,
    input logic unit_rst_n,
    input logic ports_open,
    input logic data_write,
    input logic write_pending,
    input logic write_blocked,
    input logic [`EB_TAG_W-1:0] tag_22,
    input logic use_played,
    input logic played_mask,
    input logic aligned_mask,
    input logic sample_mask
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

  wire held = write_pending && write_blocked;

  // A held write has room for one more only because bus writes are several
  // cycles apart, so a write that finds one still held would be lost.
  a_write_not_lost :
  assert property (@(posedge clk) data_write |-> !held)
  else $error("eb_playback: PLAYBACK_DATA write while an earlier one is held");

  a_held_one_or_two_cycles :
  assert property (@(posedge clk) held |=> ##1 !held)
  else $error("eb_playback: write held for more than two cycles");

  // Crossings started since the first BCR, counted here at the sample's own
  // tap, this crossing included. Below three every sample must leave masked.
  logic [1:0] sync_starts;
  wire sample_start = tag_22[`EB_TAG_VALID] && tag_22[`EB_TAG_SYNC] &&
      (tag_22[`EB_TAG_PHASE] == '0);
  wire [2:0] starts_with_this = {1'b0, sync_starts} + {2'b0, sample_start};
  wire settled = tag_22[`EB_TAG_SYNC] && (starts_with_this >= 3'd3);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) sync_starts <= '0;
    else if (sample_start && (sync_starts != 2'd3)) sync_starts <= sync_starts + 2'd1;
  end

  a_masked_until_settled :
  assert property (@(posedge clk) tag_22[`EB_TAG_VALID] && !settled |-> sample_mask)
  else $error("eb_playback: sample unmasked before the third crossing after the first BCR");

  a_settled_mask_passes :
  assert property (@(posedge clk) tag_22[`EB_TAG_VALID] && settled |->
      sample_mask == (use_played ? played_mask : aligned_mask))
  else $error("eb_playback: sample masked after the crossings that follow the first BCR");

endmodule

module eb_spy_checker (
    input logic       clk,
    input logic       unit_rst_n,
    input logic       ports_open,
    input logic       write_en,
    input logic       ram_rd_en,
    input logic       frozen,
    input logic       running,
    input logic       stop,
    input logic       restart,
    input logic [7:0] post_count
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  a_no_write_while_frozen :
  assert property (@(posedge clk) write_en |-> !frozen)
  else $error("eb_spy: ring written while frozen");

  a_read_only_frozen :
  assert property (@(posedge clk) ram_rd_en |-> frozen)
  else $error("eb_spy: ring read while recording");

  a_frozen_not_running :
  assert property (@(posedge clk) !(frozen && running))
  else $error("eb_spy: frozen and running");

  a_stop_freezes :
  assert property (@(posedge clk) stop && !restart |=> frozen)
  else $error("eb_spy: stop without freeze");

  a_stop_at_zero :
  assert property (@(posedge clk) stop |-> post_count == 8'd0)
  else $error("eb_spy: stop with %0d crossings left", post_count);

endmodule

bind eb_playback eb_playback_checker u_playback_checker (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .ports_open   (`EB_SVA_PORTS_OPEN),
    .data_write   (data_write),
    .write_pending(write_pending_reg),
    .write_blocked(write_blocked),
    .tag_22       (tag_22),
    .use_played   (use_reg),
    .played_mask  (mask_reg),
    .aligned_mask (al_mask),
    .sample_mask  (pb_mask)
);

bind eb_spy eb_spy_checker u_spy_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .write_en  (write_en_reg),
    .ram_rd_en (ram_rd_en),
    .frozen    (frozen_reg),
    .running   (running_reg),
    .stop      (stop),
    .restart   (restart),
    .post_count(post_count_reg)
);
