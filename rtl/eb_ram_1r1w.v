// Simple dual-port RAM with a bit write mask and one cycle of read latency.
// Arrays over 4,096 bits are tiled from fakeregfile_128x64 macros, columns of
// 64 bits across the word and rows of 128 words down the depth; smaller
// arrays are flip-flops. The read data holds while rd_en is low.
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

  localparam FLOP_LIMIT_BITS = 4096;
  localparam MACRO_DEPTH = 128;
  localparam MACRO_WIDTH = 64;
  localparam MACRO_ADDR_WIDTH = 7;

  localparam USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;
  localparam COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam FULL_ADDR_WIDTH = (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;
  localparam ROW_SELECT_WIDTH = (FULL_ADDR_WIDTH > MACRO_ADDR_WIDTH) ? (FULL_ADDR_WIDTH - MACRO_ADDR_WIDTH) : 1;

  generate
    if (DEPTH > (1 << ADDR_WIDTH)) begin : g_bad_parameters
      // Elaboration stops here because the address cannot reach every word.
      eb_ram_1r1w_depth_exceeds_address_range u_parameter_error ();
    end

    if (USE_MACRO) begin : g_macro
      wire    [  FULL_ADDR_WIDTH-1:0] wr_addr_full;
      wire    [  FULL_ADDR_WIDTH-1:0] rd_addr_full;
      wire    [     PADDED_WIDTH-1:0] wr_data_padded;
      wire    [     PADDED_WIDTH-1:0] wr_mask_padded;
      wire    [ROWS*PADDED_WIDTH-1:0] row_rd_data;
      wire    [             ROWS-1:0] row_rd_en;
      reg     [             ROWS-1:0] rd_row_reg;
      reg     [            WIDTH-1:0] rd_data_mux;
      integer                         row_index;

      // address and data padding
      if (FULL_ADDR_WIDTH > ADDR_WIDTH) begin : g_address_pad
        assign wr_addr_full = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, wr_addr};
        assign rd_addr_full = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, rd_addr};
      end else begin : g_address
        assign wr_addr_full = wr_addr;
        assign rd_addr_full = rd_addr;
      end

      if (PADDED_WIDTH > WIDTH) begin : g_width_pad
        assign wr_data_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_data};
        assign wr_mask_padded = {{(PADDED_WIDTH - WIDTH) {1'b0}}, wr_mask};
      end else begin : g_width
        assign wr_data_padded = wr_data;
        assign wr_mask_padded = wr_mask;
      end

      // macro array
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SELECT_WIDTH-1:0] ROW_INDEX = row;
        wire row_wr_en;

        if (ROWS > 1) begin : g_select
          assign row_wr_en = wr_en && (wr_addr_full[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_INDEX);
          assign row_rd_en[row] = rd_en && (rd_addr_full[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_INDEX);
        end else begin : g_single
          assign row_wr_en = wr_en;
          assign row_rd_en[row] = rd_en;
        end

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_wr_en),
              .waddr_in (wr_addr_full[MACRO_ADDR_WIDTH-1:0]),
              .wdata_in (wr_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in (wr_mask_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
              .rclk     (clk),
              .ren_in   (row_rd_en[row]),
              .raddr_in (rd_addr_full[MACRO_ADDR_WIDTH-1:0]),
              .rdata_out(row_rd_data[row*PADDED_WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end

      // read row select
      always @(posedge clk) begin
        if (rd_en) begin
          rd_row_reg <= row_rd_en;
        end
      end

      // The row select is one-hot and only loads with a read, so the output
      // keeps the last word read while the macros hold theirs.
      always @(*) begin
        rd_data_mux = {WIDTH{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          rd_data_mux = rd_data_mux | (row_rd_data[row_index*PADDED_WIDTH+:WIDTH] & {WIDTH{rd_row_reg[row_index]}});
        end
      end

      assign rd_data = rd_data_mux;
    end else begin : g_flop
      reg [WIDTH-1:0] word_reg   [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // write
      always @(posedge clk) begin
        if (wr_en) begin
          word_reg[wr_addr] <= (word_reg[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        end
      end

      // read
      always @(posedge clk) begin
        if (rd_en) begin
          rd_data_reg <= word_reg[rd_addr];
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
