// AXI4-Lite slave front end with one write and one read in flight. A write is
// taken only when address and data are both valid, and both ready signals
// then follow the back end's wr_req_ready, so the back end can hold a write off
// by keeping it low. A read address is taken whenever the read side is idle
// and rd_hold is low. The back end finishes every request with a done strobe
// and an error flag.
`include "eb_defs.vh"

module eb_axil_slave #(
    parameter ADDR_W = 16,
    parameter DATA_W = 32
) (
    input wire clk,
    input wire rst_n,

    input  wire [    ADDR_W-1:0] s_axil_awaddr,
    input  wire                  s_axil_awvalid,
    output wire                  s_axil_awready,
    input  wire [    DATA_W-1:0] s_axil_wdata,
    input  wire [(DATA_W/8)-1:0] s_axil_wstrb,
    input  wire                  s_axil_wvalid,
    output wire                  s_axil_wready,
    output wire [           1:0] s_axil_bresp,
    output wire                  s_axil_bvalid,
    input  wire                  s_axil_bready,
    input  wire [    ADDR_W-1:0] s_axil_araddr,
    input  wire                  s_axil_arvalid,
    output wire                  s_axil_arready,
    output wire [    DATA_W-1:0] s_axil_rdata,
    output wire [           1:0] s_axil_rresp,
    output wire                  s_axil_rvalid,
    input  wire                  s_axil_rready,

    output wire                  wr_req_valid,
    output wire [    ADDR_W-1:0] wr_req_addr,
    output wire [    DATA_W-1:0] wr_req_data,
    output wire [(DATA_W/8)-1:0] wr_req_strb,
    input  wire                  wr_req_ready,
    output wire                  wr_accept,
    input  wire                  wr_done,
    input  wire                  wr_error,

    input  wire              rd_hold,
    output wire              rd_req_valid,
    output wire [ADDR_W-1:0] rd_req_addr,
    input  wire              rd_done,
    input  wire              rd_error,
    input  wire [DATA_W-1:0] rd_data
);

  localparam [1:0] WRITE_IDLE = 2'd0;
  localparam [1:0] WRITE_REQUEST = 2'd1;
  localparam [1:0] WRITE_WAIT = 2'd2;
  localparam [1:0] WRITE_RESPONSE = 2'd3;

  localparam [1:0] READ_IDLE = 2'd0;
  localparam [1:0] READ_REQUEST = 2'd1;
  localparam [1:0] READ_RESPONSE = 2'd2;

  reg  [           1:0] write_state_reg;
  reg  [    ADDR_W-1:0] write_addr_reg;
  reg  [    DATA_W-1:0] write_data_reg;
  reg  [(DATA_W/8)-1:0] write_strb_reg;
  reg  [           1:0] bresp_reg;

  reg  [           1:0] read_state_reg;
  reg  [    ADDR_W-1:0] read_addr_reg;
  reg  [    DATA_W-1:0] rdata_reg;
  reg  [           1:0] rresp_reg;

  // write channel
  wire                  write_request = (write_state_reg == WRITE_REQUEST);
  assign wr_accept = write_request && wr_req_ready && s_axil_awvalid && s_axil_wvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_state_reg <= WRITE_IDLE;
      bresp_reg       <= `EB_RESP_OKAY;
    end else begin
      case (write_state_reg)
        WRITE_IDLE: begin
          if (s_axil_awvalid && s_axil_wvalid) begin
            write_state_reg <= WRITE_REQUEST;
          end
        end
        WRITE_REQUEST: begin
          if (wr_accept) begin
            write_state_reg <= WRITE_WAIT;
          end
        end
        WRITE_WAIT: begin
          if (wr_done) begin
            write_state_reg <= WRITE_RESPONSE;
            bresp_reg       <= wr_error ? `EB_RESP_SLVERR : `EB_RESP_OKAY;
          end
        end
        default: begin
          if (s_axil_bready) begin
            write_state_reg <= WRITE_IDLE;
          end
        end
      endcase
    end
  end

  // The master holds address and data until the handshake, so the copies
  // taken in the idle cycle stay equal to the bus while the request waits.
  always @(posedge clk) begin
    if (write_state_reg == WRITE_IDLE) begin
      write_addr_reg <= s_axil_awaddr;
      write_data_reg <= s_axil_wdata;
      write_strb_reg <= s_axil_wstrb;
    end
  end

  // read channel
  wire read_open = (read_state_reg == READ_IDLE) && !rd_hold;
  wire read_accept = read_open && s_axil_arvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg <= READ_IDLE;
      rresp_reg      <= `EB_RESP_OKAY;
      rdata_reg      <= {DATA_W{1'b0}};
    end else begin
      case (read_state_reg)
        READ_IDLE: begin
          if (read_accept) begin
            read_state_reg <= READ_REQUEST;
          end
        end
        READ_REQUEST: begin
          if (rd_done) begin
            read_state_reg <= READ_RESPONSE;
            rresp_reg      <= rd_error ? `EB_RESP_SLVERR : `EB_RESP_OKAY;
            rdata_reg      <= rd_error ? {DATA_W{1'b0}} : rd_data;
          end
        end
        default: begin
          if (s_axil_rready) begin
            read_state_reg <= READ_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (read_accept) begin
      read_addr_reg <= s_axil_araddr;
    end
  end

  // back end
  assign wr_req_valid   = write_request;
  assign wr_req_addr    = write_addr_reg;
  assign wr_req_data    = write_data_reg;
  assign wr_req_strb    = write_strb_reg;
  assign rd_req_valid   = (read_state_reg == READ_REQUEST);
  assign rd_req_addr    = read_addr_reg;

  assign s_axil_awready = write_request && wr_req_ready;
  assign s_axil_wready  = write_request && wr_req_ready;
  assign s_axil_bvalid  = (write_state_reg == WRITE_RESPONSE);
  assign s_axil_bresp   = bresp_reg;
  assign s_axil_arready = read_open;
  assign s_axil_rvalid  = (read_state_reg == READ_RESPONSE);
  assign s_axil_rdata   = rdata_reg;
  assign s_axil_rresp   = rresp_reg;

endmodule
