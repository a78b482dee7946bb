// Derandomizer of the readout, built from one-port macros side by side so
// that each word holds one crossing row of a group of slices. The copy engine
// writes with priority and the output stage reads in the other cycles. Space
// is counted in words. The copy engine reserves a whole event before it
// starts, and the output stage releases the words of a slice group once it
// has read them.
module eb_derand #(
    parameter DEPTH      = 512,
    parameter WIDTH      = 1024,
    parameter ADDR_WIDTH = 9
) (
    input wire clk,
    input wire rst_n,

    input wire                  copy_wr_valid,
    input wire [ADDR_WIDTH-1:0] copy_wr_addr,
    input wire [     WIDTH-1:0] copy_wr_data,

    input  wire                  rd_req,
    input  wire [ADDR_WIDTH-1:0] rd_addr,
    output wire                  rd_grant,
    output wire [     WIDTH-1:0] rd_data,

    input wire                       reserve_valid,
    input wire [$clog2(DEPTH+1)-1:0] reserve_words,
    input wire                       release_valid,
    input wire [                3:0] release_words,

    output wire [$clog2(DEPTH+1)-1:0] free_words,
    output wire [$clog2(DEPTH+1)-1:0] used_words
);

  localparam WORDS_W = $clog2(DEPTH + 1);
  localparam integer DEPTH_INDEX = DEPTH;
  localparam [WORDS_W-1:0] ALL_WORDS = DEPTH_INDEX[WORDS_W-1:0];

  // port
  assign rd_grant = rd_req && !copy_wr_valid;

  eb_ram_1p #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_ram (
      .clk    (clk),
      .en     (copy_wr_valid || rd_req),
      .we     (copy_wr_valid),
      .addr   (copy_wr_valid ? copy_wr_addr : rd_addr),
      .wr_data(copy_wr_data),
      .rd_data(rd_data)
  );

  // Free and used counts are kept as two registers so that neither user
  // needs a subtraction in front of its comparison.
  reg [WORDS_W-1:0] free_words_reg;
  reg [WORDS_W-1:0] used_words_reg;
  wire [WORDS_W-1:0] reserve_amount = reserve_valid ? reserve_words : {WORDS_W{1'b0}};
  wire [WORDS_W-1:0] release_amount = release_valid ? {{(WORDS_W - 4) {1'b0}}, release_words} : {WORDS_W{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      free_words_reg <= ALL_WORDS;
      used_words_reg <= {WORDS_W{1'b0}};
    end else begin
      free_words_reg <= free_words_reg - reserve_amount + release_amount;
      used_words_reg <= used_words_reg + reserve_amount - release_amount;
    end
  end

  assign free_words = free_words_reg;
  assign used_words = used_words_reg;

endmodule
