// Assertions on the learning engine of the bunch-position correction
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_bunch_learn_checker (
    input logic        clk,
    input logic        unit_rst_n,
    input logic        ports_open,
    input logic        boundary,
    input logic        sets_on,
    input logic        settled,
    input logic        speculate_now,
    input logic        acc_read,
    input logic        acc_write,
    input logic        learn_valid,
    input logic [ 3:0] learn_slice,
    input logic [ 3:0] learn_channel,
    input logic        install_start,
    input logic [ 3:0] install_slice,
    input logic [ 3:0] install_channel,
    input logic        collecting,
    input logic [11:0] gate_orbit,
    input logic [ 3:0] gate_k,
    input logic [31:0] install_count,
    input logic [31:0] discard_count
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // The unit takes its reset values at the edge that ends its reset, so after
  // a reset of one cycle the cycle before the first checked one still shows
  // the values from before it. The channel checks compare with that cycle and
  // need rst_n high in it too. The count checks take the reset value 0 as
  // legal and need no such guard.

  a_one_port_request :
  assert property (@(posedge clk) !(acc_read && acc_write))
  else $error("eb_bunch_learn: accumulator read and write in one cycle");

  // The slices pick samples with the learning channel, so it may move only
  // at the speculation step and at the decision.
  a_learning_channel_steps :
  assert property (@(posedge clk) $past(
      rst_n
  ) && $changed(
      {learn_valid, learn_slice, learn_channel}
  ) |-> $past(
      boundary || speculate_now
  ))
  else $error("eb_bunch_learn: learning channel changed outside a boundary step");

  // A gate that starts shows orbit 0 after the boundary, one that goes on
  // shows a later orbit.
  a_no_start_unsettled :
  assert property (@(posedge clk) boundary && sets_on && !settled |=>
      !(collecting && gate_orbit == 12'd0))
  else $error("eb_bunch_learn: gate started at a boundary without settled positions");

  a_install_start_pulse :
  assert property (@(posedge clk) install_start |=> !install_start)
  else $error("eb_bunch_learn: install_start longer than one cycle");

  a_install_channel_held :
  assert property (@(posedge clk) $past(
      rst_n
  ) && $changed(
      {install_slice, install_channel}
  ) |-> install_start)
  else $error("eb_bunch_learn: installing channel changed without install_start");

  a_gate_orbit_in_range :
  assert property (@(posedge clk) collecting |-> gate_k <= `EB_LEARN_K_MAX &&
      ({1'b0, gate_orbit} < (13'd1 << gate_k)))
  else $error("eb_bunch_learn: orbit %0d of a gate with k = %0d", gate_orbit, gate_k);

  a_install_count_step :
  assert property (@(posedge clk) $changed(
      install_count
  ) |-> install_count == 32'd0 || install_count == $past(
      install_count
  ) + 32'd1)
  else $error("eb_bunch_learn: install count jumped");

  a_discard_count_step :
  assert property (@(posedge clk) $changed(
      discard_count
  ) |-> discard_count == 32'd0 || discard_count - $past(
      discard_count
  ) <= 32'd2)
  else $error("eb_bunch_learn: discard count jumped");

endmodule

bind eb_bunch_learn eb_bunch_learn_checker u_bunch_learn_checker (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ports_open     (`EB_SVA_PORTS_OPEN),
    .boundary       (boundary),
    .sets_on        (tag_62[`EB_TAG_SETS_ON]),
    .settled        (tag_62[`EB_TAG_SETTLED]),
    .speculate_now  (speculate_now),
    .acc_read       (rmw_start),
    .acc_write      (acc_write),
    .learn_valid    (learn_valid_reg),
    .learn_slice    (learn_slice_reg),
    .learn_channel  (learn_channel_reg),
    .install_start  (install_start_reg),
    .install_slice  (install_slice_reg),
    .install_channel(install_channel_reg),
    .collecting     (col_valid_reg),
    .gate_orbit     (col_orbit_reg),
    .gate_k         (col_k_reg),
    .install_count  (install_count_reg),
    .discard_count  (discard_count_reg)
);
