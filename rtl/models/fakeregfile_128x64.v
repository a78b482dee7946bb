// Simulation model of the ASAP7 fakeregfile_128x64 macro (1R1W, bit write mask)
module fakeregfile_128x64 (
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 6:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in,
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 6:0] raddr_in,
    output reg  [63:0] rdata_out
);

  localparam DEPTH = 128;
  localparam WIDTH = 64;

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

  // write
  always @(posedge wclk) begin
    if (wen_in) begin
      word_reg[waddr_in] <= (word_reg[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // The collision test samples the write port on the read clock, so it only
  // holds where both clocks are one net, as they are in this design. The
  // output holds its last value while ren_in is low, and an unknown enable
  // or address makes it unknown.
  always @(posedge rclk) begin
    if ((ren_in !== 1'b0) && (^{ren_in, raddr_in} === 1'bx)) begin
      rdata_out <= {WIDTH{1'bx}};
    end else if (ren_in) begin
      if ((wen_in !== 1'b0) && (waddr_in == raddr_in)) begin
        rdata_out <= {WIDTH{1'bx}};
      end else begin
        rdata_out <= word_reg[raddr_in];
      end
    end
  end

endmodule
