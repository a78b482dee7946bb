// Testbench interfaces of eb_top, sized for the large build

interface eb_port_if (
    input logic clk
);
  logic         rst_n;
  logic [255:0] lane_data;
  logic         bcr_strobe;
  logic         ecr_strobe;
  logic         l1a_strobe;
  logic         tp_request;
  logic         tp_fire;
  logic [191:0] tower_data;
  logic [ 63:0] jet_data;
  logic [ 63:0] object_data;
  logic         lane_sof;
  logic         busy;
  logic         irq;
endinterface

interface eb_axil_if (
    input logic clk
);
  logic [15:0] awaddr;
  logic        awvalid;
  logic        awready;
  logic [31:0] wdata;
  logic [ 3:0] wstrb;
  logic        wvalid;
  logic        wready;
  logic [ 1:0] bresp;
  logic        bvalid;
  logic        bready;
  logic [15:0] araddr;
  logic        arvalid;
  logic        arready;
  logic [31:0] rdata;
  logic [ 1:0] rresp;
  logic        rvalid;
  logic        rready;
endinterface

interface eb_axis_if (
    input logic clk
);
  logic [63:0] tdata;
  logic        tvalid;
  logic        tready;
  logic        tlast;
endinterface
