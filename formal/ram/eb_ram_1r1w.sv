// Formal stand-in for the RAM wrapper: read data is a free value every cycle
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

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
