// Top-level testbench of eb_top
module tb;
  import eb_tb_pkg::*;

  parameter int NUM_SLICES = 4;
  localparam int TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam int JET_LANES = NUM_SLICES / 4;
  localparam int OBJECT_LANES = NUM_SLICES / 4;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  eb_port_if port (.clk(clk));
  eb_axil_if axil (.clk(clk));
  eb_axis_if axis (.clk(clk));

  wire [16*TOWER_LANES-1:0] tower_data;
  wire [16*JET_LANES-1:0] jet_data;
  wire [16*OBJECT_LANES-1:0] object_data;

  assign port.tower_data  = 192'(tower_data);
  assign port.jet_data    = 64'(jet_data);
  assign port.object_data = 64'(object_data);

  eb_top #(
      .NUM_SLICES(NUM_SLICES)
  ) u_dut (
      .clk           (clk),
      .rst_n         (port.rst_n),
      .s_lane_data   (port.lane_data[16*NUM_SLICES-1:0]),
      .bcr_strobe    (port.bcr_strobe),
      .ecr_strobe    (port.ecr_strobe),
      .l1a_strobe    (port.l1a_strobe),
      .tp_request    (port.tp_request),
      .tp_fire       (port.tp_fire),
      .m_tower_data  (tower_data),
      .m_jet_data    (jet_data),
      .m_object_data (object_data),
      .m_lane_sof    (port.lane_sof),
      .m_axis_tdata  (axis.tdata),
      .m_axis_tvalid (axis.tvalid),
      .m_axis_tready (axis.tready),
      .m_axis_tlast  (axis.tlast),
      .busy          (port.busy),
      .s_axil_awaddr (axil.awaddr),
      .s_axil_awvalid(axil.awvalid),
      .s_axil_awready(axil.awready),
      .s_axil_wdata  (axil.wdata),
      .s_axil_wstrb  (axil.wstrb),
      .s_axil_wvalid (axil.wvalid),
      .s_axil_wready (axil.wready),
      .s_axil_bresp  (axil.bresp),
      .s_axil_bvalid (axil.bvalid),
      .s_axil_bready (axil.bready),
      .s_axil_araddr (axil.araddr),
      .s_axil_arvalid(axil.arvalid),
      .s_axil_arready(axil.arready),
      .s_axil_rdata  (axil.rdata),
      .s_axil_rresp  (axil.rresp),
      .s_axil_rvalid (axil.rvalid),
      .s_axil_rready (axil.rready),
      .irq           (port.irq)
  );

  eb_knobs     knobs;
  eb_env       env;
  eb_test_base test;

  initial begin
    knobs = new;
    knobs.num_slices = NUM_SLICES;
    knobs.from_plusargs();
    void'($urandom(knobs.seed));
    knobs.random_skews();
    env = new(knobs, port, axil, axis);
    env.init_signals();
    test = create_test(knobs.test_name, env);
    if (test == null) begin
      $display("FAIL %s: no such test", knobs.test_name);
      $fatal(1, "unknown test");
    end
    begin
      static string skews = "";
      for (int s = 0; s < NUM_SLICES; s++) skews = {skews, $sformatf(" %0d", knobs.skew[s])};
      $display("test %s, seed %0d, %0d slices, lane skews%s", knobs.test_name, knobs.seed,
               NUM_SLICES, skews);
    end
    test.run();
  end

  always @(posedge clk) if (env != null) env.sample();
  always @(negedge clk) if (env != null) env.drive();
endmodule
