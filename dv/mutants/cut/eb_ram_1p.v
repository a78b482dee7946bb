// Stand-in for the RAM wrapper in equivalence proofs. The array is cut out,
// so only the accesses that change or read it are compared.
module eb_ram_1p #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 32,
    parameter ADDR_WIDTH = 8
) (
    input  wire                  clk,
    input  wire                  en,
    input  wire                  we,
    input  wire [ADDR_WIDTH-1:0] addr,
    input  wire [     WIDTH-1:0] wr_data,
    output wire [     WIDTH-1:0] rd_data
);

  eb_ram_cut #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH     (WIDTH)
  ) u_cut (
      .clk    (clk),
      .wr_en  (en && we),
      .wr_addr((en && we) ? addr : {ADDR_WIDTH{1'b0}}),
      .wr_data((en && we) ? wr_data : {WIDTH{1'b0}}),
      .wr_mask({WIDTH{1'b0}}),
      .rd_en  (en && !we),
      .rd_addr((en && !we) ? addr : {ADDR_WIDTH{1'b0}}),
      .rd_data(rd_data)
  );

endmodule
