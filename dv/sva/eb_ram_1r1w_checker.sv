// Assertions on the ports of eb_ram_1r1w
module eb_ram_1r1w_checker #(
    parameter int DEPTH      = 128,
    parameter int ADDR_WIDTH = 7
) (
    input logic                  clk,
    input logic                  wr_en,
    input logic [ADDR_WIDTH-1:0] wr_addr,
    input logic                  rd_en,
    input logic [ADDR_WIDTH-1:0] rd_addr
);

  // The macros return X when one word is read and written in the same cycle,
  // and the flip-flop mapping would return the old word, so the design must
  // never do it. The full address is compared because a collision anywhere in
  // a row of macros corrupts the whole word.
  a_no_same_word_read_write :
  assert property (@(posedge clk) (wr_en === 1'b1 && rd_en === 1'b1) |-> (wr_addr != rd_addr))
  else $error("eb_ram_1r1w: read and write of word %0d in one cycle", rd_addr);

  a_write_in_range :
  assert property (@(posedge clk) (wr_en === 1'b1) |-> (int'(wr_addr) < DEPTH))
  else $error("eb_ram_1r1w: write address %0d past depth %0d", wr_addr, DEPTH);

  a_read_in_range :
  assert property (@(posedge clk) (rd_en === 1'b1) |-> (int'(rd_addr) < DEPTH))
  else $error("eb_ram_1r1w: read address %0d past depth %0d", rd_addr, DEPTH);

endmodule
