// Simulation model of the ASAP7 fakeram7_2048x39 macro (one port, no write mask)
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam DEPTH = 2048;
  localparam WIDTH = 39;

  reg [WIDTH-1:0] word_reg[0:DEPTH-1];

  // The output holds its last value on a write and while ce_in is low. An
  // unknown enable or address makes it unknown.
  always @(posedge clk) begin
    if ((ce_in !== 1'b0) && (^{ce_in, we_in, addr_in} === 1'bx)) begin
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in) begin
      if (we_in) begin
        word_reg[addr_in] <= wd_in;
      end else begin
        rd_out <= word_reg[addr_in];
      end
    end
  end

endmodule
