// Table port and learning set-up. TABLE_ADDR points at one entry of the
// bunch-position correction, and every TABLE_DATA access goes to its slice as
// one request that waits for table_ack. A TABLE_DATA read and write never
// overlap, so the slices see one access at a time. An access steps x when it
// starts, so it comes before a TABLE_ADDR write that lands while it waits.
`include "eb_defs.vh"

module eb_regs_table #(
    parameter NUM_SLICES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire        wr_global,
    input  wire [ 5:0] wr_word,
    input  wire [ 2:0] wr_mask_index,
    input  wire [31:0] wr_req_data,
    input  wire [ 3:0] wr_req_strb,
    input  wire        wr_accept,
    input  wire        wr_table,
    input  wire        rd_req_valid,
    input  wire [15:2] rd_req_addr,
    input  wire        rd_readable,
    input  wire        read_idle,
    input  wire        read_table_decode,
    input  wire        read_table_wait,
    output wire [31:0] rd_value,
    output wire        rd_hold,
    output wire        rd_table_pending,
    output wire        wr_addr_hold,
    output wire        table_g_exists,
    output wire        table_write_start,
    output wire        table_write_done,

    output wire                        table_req,
    output wire                        table_write,
    output wire [                 3:0] table_slice,
    output wire [                 3:0] table_channel,
    output wire [`EB_BUNCH_ADDR_W-1:0] table_crossing,
    output wire [      `EB_CORR_W-1:0] table_wdata,
    output wire [      `EB_CORR_W-1:0] table_wmask,
    input  wire                        table_ack,

    output wire                                         learn_enable,
    output wire [                    `EB_LEARN_K_W-1:0] learn_k,
    output wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE-1:0] learn_mask
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE * NUM_SLICES;
  localparam [`EB_CHANNEL_G_W:0] CHANNEL_LIMIT = CHANNELS[`EB_CHANNEL_G_W:0];
  localparam LEARN_MASK_BITS = 256;

  // register words (address bits 7:2)
  localparam [5:0] WORD_LEARN_CONFIG = 6'd28;
  localparam [5:0] WORD_TABLE_ADDR = 6'd32;
  localparam [5:0] WORD_TABLE_DATA = 6'd33;

  // LEARN_MASK words 40 to 47 share address bits 7:5
  localparam [2:0] LEARN_MASK_PAGE = 3'b101;

  `include "eb_merge_bytes.vh"

  // Table address. A TABLE_DATA access steps x in the cycle it starts, with
  // the x and increment bit that it takes, so the access and its step come
  // before a TABLE_ADDR write that lands while it waits. No read sees the
  // step before the answer: reads are held while a table write waits, and a
  // TABLE_DATA read keeps the read channel.
  reg [`EB_BUNCH_ADDR_W-1:0] table_x_reg;
  reg [`EB_CHANNEL_G_W-1:0] table_g_reg;
  reg table_increment_reg;
  wire table_step;

  wire [31:0] table_addr_word = {table_increment_reg, 7'd0, table_g_reg, 4'd0, table_x_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] table_addr_merged = merge_bytes(table_addr_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      table_x_reg         <= {`EB_BUNCH_ADDR_W{1'b0}};
      table_g_reg         <= {`EB_CHANNEL_G_W{1'b0}};
      table_increment_reg <= 1'b0;
    end else if (wr_global && (wr_word == WORD_TABLE_ADDR)) begin
      table_x_reg         <= table_addr_merged[11:0];
      table_g_reg         <= table_addr_merged[23:16];
      table_increment_reg <= table_addr_merged[31];
    end else if (table_step) begin
      table_x_reg <= table_x_reg + 1'b1;
    end
  end

  // Channel g = 16q + r lies in slice q, or in slice q + 1 exactly when
  // q + r >= 15 (true for every g below 240). The channel within the slice is
  // then g + slice modulo 16.
  wire [3:0] table_g_high = table_g_reg[7:4];
  wire [3:0] table_g_low = table_g_reg[3:0];
  wire [4:0] table_digit_sum = {1'b0, table_g_high} + {1'b0, table_g_low};
  wire [3:0] table_g_slice = table_g_high + {3'd0, (table_digit_sum >= 5'd15)};
  wire [3:0] table_g_channel = table_g_low + table_g_slice;
  assign table_g_exists = ({1'b0, table_g_reg} < CHANNEL_LIMIT);

  // table port
  reg table_busy_reg;
  reg table_req_reg;
  reg table_write_reg;
  reg [3:0] table_slice_reg;
  reg [3:0] table_channel_reg;
  reg [`EB_BUNCH_ADDR_W-1:0] table_crossing_reg;
  reg [`EB_CORR_W-1:0] table_wdata_reg;
  reg [`EB_CORR_W-1:0] table_wmask_reg;

  wire table_write_access = wr_accept && wr_table;
  wire table_read_access = read_table_decode && rd_readable;
  assign table_write_start = table_write_access && table_g_exists;
  wire table_read_start = table_read_access && table_g_exists;
  wire [`EB_CORR_W-1:0] table_strobe_mask = {
    {(`EB_CORR_W - 8) {wr_req_strb[1]}}, {8{wr_req_strb[0]}}
  };
  wire table_done = table_busy_reg && table_ack;

  assign table_step = (table_write_start || table_read_start) && table_increment_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_busy_reg     <= 1'b0;
      table_req_reg      <= 1'b0;
      table_write_reg    <= 1'b0;
      table_slice_reg    <= 4'd0;
      table_channel_reg  <= 4'd0;
      table_crossing_reg <= {`EB_BUNCH_ADDR_W{1'b0}};
      table_wdata_reg    <= {`EB_CORR_W{1'b0}};
      table_wmask_reg    <= {`EB_CORR_W{1'b0}};
    end else begin
      table_req_reg <= table_write_start || table_read_start;
      if (table_write_start || table_read_start) begin
        table_busy_reg     <= 1'b1;
        table_write_reg    <= table_write_start;
        table_slice_reg    <= table_g_slice;
        table_channel_reg  <= table_g_channel;
        table_crossing_reg <= table_x_reg;
        table_wdata_reg    <= wr_req_data[`EB_CORR_W-1:0];
        table_wmask_reg    <= table_write_start ? table_strobe_mask : {`EB_CORR_W{1'b0}};
      end else if (table_done) begin
        table_busy_reg <= 1'b0;
      end
    end
  end

  assign table_req      = table_req_reg;
  assign table_write    = table_write_reg;
  assign table_slice    = table_slice_reg;
  assign table_channel  = table_channel_reg;
  assign table_crossing = table_crossing_reg;
  assign table_wdata    = table_wdata_reg;
  assign table_wmask    = table_wmask_reg;

  // A TABLE_DATA read that arrived behind a TABLE_DATA write would wait for
  // the write's answer as well as its own and could miss its response limit,
  // so no read address is taken while such a write waits or runs.
  wire rd_table_addr = (rd_req_addr[15:2] == {8'd0, WORD_TABLE_DATA});
  wire rd_table_arrived = read_idle && rd_req_valid && rd_table_addr;

  assign rd_hold = wr_table || (table_busy_reg && table_write_reg);
  assign rd_table_pending = rd_table_arrived || read_table_decode || read_table_wait;
  assign table_write_done = table_done && table_write_reg;

  // A TABLE_DATA read takes TABLE_ADDR and steps x two cycles after its AR
  // handshake, in its decode cycle. A TABLE_ADDR write is held in that cycle
  // and the one before, so every one taken after the AR handshake comes after
  // the read and its step, and merges with the stepped x.
  assign wr_addr_hold = (rd_table_arrived || read_table_decode) && (wr_word == WORD_TABLE_ADDR);

  // learning set-up, live
  reg learn_enable_reg;
  reg [`EB_LEARN_K_W-1:0] learn_k_reg;
  reg [CHANNELS-1:0] learn_mask_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEARN_MASK_BITS-1:0] learn_mask_next;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [31:0] learn_config_word = {20'd0, learn_k_reg, 7'd0, learn_enable_reg};
  wire [LEARN_MASK_BITS-1:0] learn_mask_words = {
    {(LEARN_MASK_BITS - CHANNELS) {1'b0}}, learn_mask_reg
  };
  wire learn_mask_write = wr_global && (wr_word[5:3] == LEARN_MASK_PAGE);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] learn_config_merged = merge_bytes(learn_config_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] learn_mask_merged = merge_bytes(
      learn_mask_words[{wr_mask_index, 5'd0}+:32], wr_req_data, wr_req_strb
  );

  // bits of channels beyond the build fall away here
  always @(*) begin
    learn_mask_next = learn_mask_words;
    learn_mask_next[{wr_mask_index, 5'd0}+:32] = learn_mask_merged;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_enable_reg <= 1'b0;
      learn_k_reg      <= {`EB_LEARN_K_W{1'b0}};
      learn_mask_reg   <= {CHANNELS{1'b0}};
    end else begin
      if (wr_global && (wr_word == WORD_LEARN_CONFIG)) begin
        learn_enable_reg <= learn_config_merged[0];
        learn_k_reg      <= learn_config_merged[11:8];
      end
      if (learn_mask_write) begin
        learn_mask_reg <= learn_mask_next[CHANNELS-1:0];
      end
    end
  end

  assign learn_enable = learn_enable_reg;
  assign learn_k      = learn_k_reg;
  assign learn_mask   = learn_mask_reg;

  // read select, zero for words kept elsewhere
  reg [31:0] read_value;

  always @(*) begin
    case (rd_req_addr[7:2])
      WORD_LEARN_CONFIG: read_value = learn_config_word;
      WORD_TABLE_ADDR:   read_value = table_addr_word;
      default: begin
        if (rd_req_addr[7:5] == LEARN_MASK_PAGE) begin
          read_value = learn_mask_words[{rd_req_addr[4:2], 5'd0}+:32];
        end else begin
          read_value = 32'd0;
        end
      end
    endcase
  end

  assign rd_value = read_value;

endmodule
