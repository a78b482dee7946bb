// Single-port RAM with one cycle of read latency, read when en is high and we
// low. Arrays over 4,096 bits are tiled from fakeram7_2048x39 macros when the
// width is 39, from fakeram7_256x256 when it is a multiple of 256 and from
// fakeram7_256x32 otherwise; smaller arrays are flip-flops. The read data
// holds until the next read.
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

  localparam FLOP_LIMIT_BITS = 4096;
  localparam MACRO_DEPTH = 256;
  localparam MACRO_ADDR_WIDTH = 8;
  localparam WIDE_MACRO_WIDTH = 256;
  localparam NARROW_MACRO_WIDTH = 32;

  localparam USE_MACRO = (DEPTH * WIDTH) > FLOP_LIMIT_BITS;
  localparam DEEP_WIDTH = 39;
  localparam DEEP_DEPTH = 2048;
  localparam DEEP_ADDR_WIDTH = 11;
  localparam USE_DEEP_MACRO = USE_MACRO && (WIDTH == DEEP_WIDTH);
  localparam DEEP_ROWS = (DEPTH + DEEP_DEPTH - 1) / DEEP_DEPTH;
  localparam DEEP_FULL_ADDR_WIDTH = (ADDR_WIDTH > DEEP_ADDR_WIDTH) ? ADDR_WIDTH : DEEP_ADDR_WIDTH;
  localparam DEEP_SELECT_WIDTH = (DEEP_FULL_ADDR_WIDTH > DEEP_ADDR_WIDTH) ?
      (DEEP_FULL_ADDR_WIDTH - DEEP_ADDR_WIDTH) : 1;
  localparam USE_WIDE_MACRO = (WIDTH % WIDE_MACRO_WIDTH) == 0;
  localparam MACRO_WIDTH = USE_WIDE_MACRO ? WIDE_MACRO_WIDTH : NARROW_MACRO_WIDTH;
  localparam COLUMNS = WIDTH / MACRO_WIDTH;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam FULL_ADDR_WIDTH = (ADDR_WIDTH > MACRO_ADDR_WIDTH) ? ADDR_WIDTH : MACRO_ADDR_WIDTH;
  localparam ROW_SELECT_WIDTH = (FULL_ADDR_WIDTH > MACRO_ADDR_WIDTH) ? (FULL_ADDR_WIDTH - MACRO_ADDR_WIDTH) : 1;

  generate
    if (DEPTH > (1 << ADDR_WIDTH)) begin : g_bad_depth
      // Elaboration stops here because the address cannot reach every word.
      eb_ram_1p_depth_exceeds_address_range u_parameter_error ();
    end

    if (USE_MACRO && !USE_DEEP_MACRO && ((WIDTH % NARROW_MACRO_WIDTH) != 0)) begin : g_bad_width
      // Elaboration stops here because no macro tiles this width.
      eb_ram_1p_width_not_multiple_of_32 u_parameter_error ();
    end

    if (USE_DEEP_MACRO) begin : g_deep_macro
      wire    [DEEP_FULL_ADDR_WIDTH-1:0] addr_full;
      wire    [     DEEP_ROWS*WIDTH-1:0] row_rd_data;
      wire    [           DEEP_ROWS-1:0] row_rd_en;
      reg     [           DEEP_ROWS-1:0] rd_row_reg;
      reg     [               WIDTH-1:0] rd_data_mux;
      integer                            row_index;

      // address padding
      if (DEEP_FULL_ADDR_WIDTH > ADDR_WIDTH) begin : g_address_pad
        assign addr_full = {{(DEEP_FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_address
        assign addr_full = addr;
      end

      // one macro per 2,048 words
      genvar row;
      for (row = 0; row < DEEP_ROWS; row = row + 1) begin : g_row
        localparam [DEEP_SELECT_WIDTH-1:0] ROW_INDEX = row;
        wire row_en;

        if (DEEP_ROWS > 1) begin : g_select
          assign row_en = en && (addr_full[DEEP_FULL_ADDR_WIDTH-1:DEEP_ADDR_WIDTH] == ROW_INDEX);
        end else begin : g_single
          assign row_en = en;
        end

        assign row_rd_en[row] = row_en && !we;

        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en),
            .we_in  (we),
            .addr_in(addr_full[DEEP_ADDR_WIDTH-1:0]),
            .wd_in  (wr_data),
            .rd_out (row_rd_data[row*WIDTH+:WIDTH])
        );
      end

      // read row select
      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_reg <= row_rd_en;
        end
      end

      always @(*) begin
        rd_data_mux = {WIDTH{1'b0}};
        for (row_index = 0; row_index < DEEP_ROWS; row_index = row_index + 1) begin
          rd_data_mux = rd_data_mux | (row_rd_data[row_index*WIDTH+:WIDTH] & {WIDTH{rd_row_reg[row_index]}});
        end
      end

      assign rd_data = rd_data_mux;
    end else if (USE_MACRO) begin : g_macro
      wire    [FULL_ADDR_WIDTH-1:0] addr_full;
      wire    [     ROWS*WIDTH-1:0] row_rd_data;
      wire    [           ROWS-1:0] row_rd_en;
      reg     [           ROWS-1:0] rd_row_reg;
      reg     [          WIDTH-1:0] rd_data_mux;
      integer                       row_index;

      // address padding
      if (FULL_ADDR_WIDTH > ADDR_WIDTH) begin : g_address_pad
        assign addr_full = {{(FULL_ADDR_WIDTH - ADDR_WIDTH) {1'b0}}, addr};
      end else begin : g_address
        assign addr_full = addr;
      end

      // macro array
      genvar row;
      genvar column;
      for (row = 0; row < ROWS; row = row + 1) begin : g_row
        localparam [ROW_SELECT_WIDTH-1:0] ROW_INDEX = row;
        wire row_en;

        if (ROWS > 1) begin : g_select
          assign row_en = en && (addr_full[FULL_ADDR_WIDTH-1:MACRO_ADDR_WIDTH] == ROW_INDEX);
        end else begin : g_single
          assign row_en = en;
        end

        assign row_rd_en[row] = row_en && !we;

        for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
          if (USE_WIDE_MACRO) begin : g_wide
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_full[MACRO_ADDR_WIDTH-1:0]),
                .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rd_data[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_narrow
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (row_en),
                .we_in  (we),
                .addr_in(addr_full[MACRO_ADDR_WIDTH-1:0]),
                .wd_in  (wr_data[column*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rd_data[row*WIDTH+column*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      // read row select
      always @(posedge clk) begin
        if (en && !we) begin
          rd_row_reg <= row_rd_en;
        end
      end

      always @(*) begin
        rd_data_mux = {WIDTH{1'b0}};
        for (row_index = 0; row_index < ROWS; row_index = row_index + 1) begin
          rd_data_mux = rd_data_mux | (row_rd_data[row_index*WIDTH+:WIDTH] & {WIDTH{rd_row_reg[row_index]}});
        end
      end

      assign rd_data = rd_data_mux;
    end else begin : g_flop
      reg [WIDTH-1:0] word_reg   [0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            word_reg[addr] <= wr_data;
          end else begin
            rd_data_reg <= word_reg[addr];
          end
        end
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
