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

  // the stages hold unknown values until rst_n has passed both
  int   cycles_seen = 0;
  logic rst_n_1;
  logic rst_n_2;

  always_ff @(posedge clk) begin
    if (cycles_seen < 2) cycles_seen <= cycles_seen + 1;
    rst_n_1 <= rst_n;
    rst_n_2 <= rst_n_1;
  end

  wire any_low = !rst_n || !rst_n_1 || !first_stage1 || !(&stage2);

  a_stage1_delay :
  assert property (@(posedge clk) disable iff (cycles_seen < 1) first_stage1 == rst_n_1)
  else $error("eb_reset_tree: stage 1 is not rst_n of the cycle before");

  a_stage2_delay :
  assert property (@(posedge clk) disable iff (cycles_seen < 2) stage2 == {STAGE2_COUNT{rst_n_2}})
  else $error("eb_reset_tree: a stage-2 register is not rst_n of two cycles before");

  a_closed_in_reset :
  assert property (@(posedge clk) disable iff (cycles_seen < 2) any_low |-> !ports_open)
  else $error("eb_reset_tree: ports open while rst_n or a stage is low");

  a_open_after_reset :
  assert property (@(posedge clk) disable iff (cycles_seen < 2)
      (rst_n && rst_n_1 && rst_n_2) |-> ports_open)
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
