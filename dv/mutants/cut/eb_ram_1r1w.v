// Stand-in for the RAM wrapper in equivalence proofs. The array is cut out,
// so only the accesses that change or read it are compared.
module eb_ram_1r1w #(
    parameter DEPTH      = 128,
    parameter WIDTH      = 64,
    parameter ADDR_WIDTH = 7
) (
    input  wire                  clk,
    input  wire                  wr_en,
    input  wire [ADDR_WIDTH-1:0] wr_addr,
    input  wire [     WIDTH-1:0] wr_data,
    input  wire [     WIDTH-1:0] wr_mask,
    input  wire                  rd_en,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire [     WIDTH-1:0] rd_data
);

  eb_ram_cut #(
      .ADDR_WIDTH(ADDR_WIDTH),
      .WIDTH     (WIDTH)
  ) u_cut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_en ? wr_addr : {ADDR_WIDTH{1'b0}}),
      .wr_data(wr_en ? (wr_data & wr_mask) : {WIDTH{1'b0}}),
      .wr_mask(wr_en ? wr_mask : {WIDTH{1'b0}}),
      .rd_en  (rd_en),
      .rd_addr(rd_en ? rd_addr : {ADDR_WIDTH{1'b0}}),
      .rd_data(rd_data)
  );

endmodule
