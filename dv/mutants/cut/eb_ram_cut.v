// Ports of a cut RAM: its inputs are compared and its read data is shared
(* blackbox *)
module eb_ram_cut #(
    parameter ADDR_WIDTH = 8,
    parameter WIDTH      = 32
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
endmodule
