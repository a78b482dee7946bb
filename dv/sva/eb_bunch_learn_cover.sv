// Cover points of the learning engine: discards by reason, finished installs
// and gate starts held for unsettled positions
`include "eb_defs.vh"

module eb_bunch_learn_cover (
    input logic clk,
    input logic unit_rst_n,
    input logic boundary,
    input logic renumber,
    input logic collecting,
    input logic installing,
    input logic gate_hit,
    input logic install_hit,
    input logic taint,
    input logic enable,
    input logic mask_bit,
    input logic install_done,
    input logic sets_on,
    input logic settled,
    input logic continuing,
    input logic next_valid,
    input logic gate_start
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // Each discard is covered with its reason alone, so that every reason is
  // seen to end a gate by itself.
  wire gate_end = boundary && collecting && !renumber;

  c_discard_renumber_collecting :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && collecting && renumber);

  c_discard_renumber_installing :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && installing && renumber);

  c_discard_setup_collecting :
  cover property (@(posedge clk) disable iff (!rst_n)
      gate_end && gate_hit && !taint && enable && mask_bit);

  c_discard_setup_installing :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary && installing && !renumber && install_hit);

  c_discard_taint :
  cover property (@(posedge clk) disable iff (!rst_n)
      gate_end && taint && !gate_hit && enable && mask_bit);

  c_discard_mask :
  cover property (@(posedge clk) disable iff (!rst_n)
      gate_end && !mask_bit && !gate_hit && !taint && enable);

  c_discard_enable :
  cover property (@(posedge clk) disable iff (!rst_n) gate_end && !enable && !gate_hit && !taint);

  c_install_done :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && install_done);

  // held gate start, and the start at the first settled boundary after it
  wire  start_refused = boundary && sets_on && !settled && !continuing && enable && next_valid;
  logic start_waiting;

  always_ff @(posedge clk) begin
    if (!rst_n) start_waiting <= 1'b0;
    else if (boundary) start_waiting <= start_refused;
  end

  c_start_refused :
  cover property (@(posedge clk) disable iff (!rst_n) start_refused);

  c_start_after_settling :
  cover property (@(posedge clk) disable iff (!rst_n)
      boundary && start_waiting && sets_on && settled && gate_start);

endmodule

bind eb_bunch_learn eb_bunch_learn_cover u_bunch_learn_cover (
    .clk         (clk),
    .unit_rst_n  (rst_n),
    .boundary    (boundary),
    .renumber    (renumber),
    .collecting  (col_valid_reg),
    .installing  (ins_valid_reg),
    .gate_hit    (gate_hit),
    .install_hit (install_hit),
    .taint       (col_taint_reg),
    .enable      (dec_enable_reg),
    .mask_bit    (gate_mask_reg),
    .install_done(install_done),
    .sets_on     (tag_62[`EB_TAG_SETS_ON]),
    .settled     (tag_62[`EB_TAG_SETTLED]),
    .continuing  (gate_continue),
    .next_valid  (next_valid_reg),
    .gate_start  (gate_start)
);
