// Assertions on the ports of eb_fir
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_fir_checker (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   ports_open,
    // the checker looks at the phase, commit and valid fields only
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [  `EB_TAG_W-1:0] tag_24,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                   cfg_read,
    input logic [           31:0] cfg_rdata,
    input logic [    `EB_Y_W-1:0] fir_y,
    input logic                   fir_m5,
    input logic [ `EB_CORR_W-1:0] fir_s,
    input logic                   fir_t5,
    input logic                   setup_changed,
    input logic [`EB_PHASE_W-1:0] setup_channel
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

  // the tag chain only ever shows phases 0 to 14 in a valid tag
  a_phase_in_range :
  assert property (@(posedge clk) tag_24[`EB_TAG_VALID] |-> (tag_24[`EB_TAG_PHASE] < `EB_PHASES))
  else $error("eb_fir: valid tag with phase %0d", tag_24[`EB_TAG_PHASE]);

  // Phases follow each other, except that the first BCR after reset may
  // restart the crossing at phase 0 from any phase.
  logic [`EB_PHASE_W-1:0] phase_previous;
  logic                   valid_previous;

  always_ff @(posedge clk) begin
    phase_previous <= tag_24[`EB_TAG_PHASE];
    valid_previous <= rst_n && tag_24[`EB_TAG_VALID];
  end

  wire [`EB_PHASE_W-1:0] phase_following =
      (phase_previous == `EB_PHASES - 1) ? '0 : phase_previous + 1'b1;

  a_phase_steps :
  assert property (@(posedge clk)
    (tag_24[`EB_TAG_VALID] && valid_previous) |->
      (tag_24[`EB_TAG_PHASE] == phase_following || tag_24[`EB_TAG_PHASE] == '0))
  else $error("eb_fir: phase %0d after %0d", tag_24[`EB_TAG_PHASE], phase_previous);

  a_rdata_quiet :
  assert property (@(posedge clk) !$past(cfg_read) |-> (cfg_rdata == 32'd0))
  else $error("eb_fir: read data %08h without a read", cfg_rdata);

  a_outputs_known :
  assert property (@(posedge clk) !$isunknown(
      {fir_y, fir_m5, fir_s, fir_t5, setup_changed, setup_channel, cfg_rdata}
  ))
  else $error("eb_fir: unknown output");

  // a setup report follows a commit tag of its own channel by one cycle
  a_setup_after_commit :
  assert property (@(posedge clk) setup_changed |-> ($past(
      tag_24[`EB_TAG_VALID] && tag_24[`EB_TAG_COMMIT]
  ) && setup_channel == $past(
      tag_24[`EB_TAG_PHASE]
  )))
  else $error("eb_fir: setup report of channel %0d without its commit", setup_channel);

endmodule

bind eb_fir eb_fir_checker u_fir_checker (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .ports_open   (`EB_SVA_PORTS_OPEN),
    .tag_24       (tag_24),
    .cfg_read     (cfg_read),
    .cfg_rdata    (cfg_rdata),
    .fir_y        (fir_y),
    .fir_m5       (fir_m5),
    .fir_s        (fir_s),
    .fir_t5       (fir_t5),
    .setup_changed(setup_changed),
    .setup_channel(setup_channel)
);
