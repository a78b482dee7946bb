// Formal stand-in for the RAM wrapper: read data is a free value every cycle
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

  (* anyseq *) wire [WIDTH-1:0] free_data;

  assign rd_data = free_data;

endmodule
