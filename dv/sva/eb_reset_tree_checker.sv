// Checkers of the reset tree and of the ports that it closes, with their binds
/* verilator lint_off DECLFILENAME */

module eb_reset_tree_checker #(
    parameter int STAGE2_COUNT = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    first_stage1,
    input logic [STAGE2_COUNT-1:0] stage2,
    input logic                    ports_open
);

  // The stages start unknown, so these properties keep no state of their own
  // and look back only at cycles that have passed. The unit checkers start
  // when the ports first open, which is safe only if rst_n is low at the
  // first clock edge.
  initial begin
    @(posedge clk);
    a_reset_from_start :
    assert ($sampled(!rst_n))
    else $error("eb_reset_tree: rst_n is not low at the first clock edge");
  end

  a_stage1_delay :
  assert property (@(posedge clk) 1'b1 |=> first_stage1 == $past(rst_n))
  else $error("eb_reset_tree: stage 1 is not rst_n of the cycle before");

  a_stage2_delay :
  assert property (@(posedge clk) 1'b1 |=> ##1 stage2 == {STAGE2_COUNT{$past(rst_n, 2)}})
  else $error("eb_reset_tree: a stage-2 register is not rst_n of two cycles before");

  // closed while rst_n or a stage is low
  a_closed_in_reset :
  assert property (@(posedge clk) !rst_n || !first_stage1 || !(&stage2) |-> !ports_open)
  else $error("eb_reset_tree: ports open while rst_n or a stage is low");

  a_closed_two_more :
  assert property (@(posedge clk) !rst_n |=> !ports_open ##1 !ports_open)
  else $error("eb_reset_tree: ports open within two cycles of rst_n low");

  a_open_after_reset :
  assert property (@(posedge clk) rst_n ##1 rst_n ##1 rst_n |-> ports_open)
  else $error("eb_reset_tree: ports closed with rst_n high for three cycles");

endmodule

module eb_top_ports_checker (
    input logic clk,
    input logic ports_open,
    input logic bcr_open,
    input logic ecr_open,
    input logic l1a_open,
    input logic tp_request_open,
    input logic awvalid_open,
    input logic wvalid_open,
    input logic bready_open,
    input logic arvalid_open,
    input logic rready_open,
    input logic tready_open,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axis_tvalid
);

  a_ports_quiet :
  assert property (@(posedge clk) !ports_open |->
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid &&
      !m_axis_tvalid)
  else $error("eb_top: ready or valid high on a closed port");

  a_inputs_ignored :
  assert property (@(posedge clk) !ports_open |->
      !bcr_open && !ecr_open && !l1a_open && !tp_request_open && !awvalid_open && !wvalid_open &&
      !bready_open && !arvalid_open && !rready_open && !tready_open)
  else $error("eb_top: a closed port passes a strobe, valid or ready to a unit");

endmodule

bind eb_reset_tree eb_reset_tree_checker #(
    .STAGE2_COUNT(SLICES * `EB_SLICE_RESETS + UNITS)
) u_reset_tree_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .first_stage1(first_stage1),
    .stage2      ({slice_rst_n, unit_rst_n}),
    .ports_open  (ports_open)
);

bind eb_top eb_top_ports_checker u_ports_checker (
    .clk            (clk),
    .ports_open     (ports_open),
    .bcr_open       (bcr_open),
    .ecr_open       (ecr_open),
    .l1a_open       (l1a_open),
    .tp_request_open(tp_request_open),
    .awvalid_open   (awvalid_open),
    .wvalid_open    (wvalid_open),
    .bready_open    (bready_open),
    .arvalid_open   (arvalid_open),
    .rready_open    (rready_open),
    .tready_open    (tready_open),
    .s_axil_awready (s_axil_awready),
    .s_axil_wready  (s_axil_wready),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_rvalid  (s_axil_rvalid),
    .m_axis_tvalid  (m_axis_tvalid)
);
/* verilator lint_on DECLFILENAME */
