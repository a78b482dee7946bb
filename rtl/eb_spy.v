// Spy memory of one slice. A ring of 32 crossings, addressed by the crossing
// index mod 32, records the sample words (offset 24) or the result words
// (offset 79) of the 15 channels, whole crossings only. A trigger lets the ring run for
// SPY_CONFIG.post more crossings and then freezes it, and software reads the
// frozen ring oldest crossing first. Reads return zero while the ring records,
// so the RAM is never read and written in one cycle.
`include "eb_defs.vh"

module eb_spy #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only phase, index, commit and valid are used from the taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_22,
    input  wire [     `EB_TAG_W-1:0] tag_24,
    input  wire [     `EB_TAG_W-1:0] tag_79,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [    `EB_LANE_W-1:0] sample_word,
    input  wire [    `EB_LANE_W-1:0] result_word,
    input  wire                      spy_source,
    input  wire                      spy_on_accept,
    input  wire                      spy_on_test_pulse,
    input  wire [               7:0] spy_post,
    input  wire                      spy_trigger,
    input  wire                      spy_arm,
    input  wire                      acc_valid,
    input  wire                      tp_fire,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // only the low two bytes hold fields of this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] cfg_rdata
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam SLOTS = 32;
  localparam SLOT_INDEX_W = 5;
  localparam CHANNEL_W = `EB_PHASE_W;
  localparam ADDR_W = SLOT_INDEX_W + CHANNEL_W;
  localparam POST_W = 8;
  localparam RAM_DEPTH = 128;
  localparam RAM_ADDR_W = 7;
  localparam RAM_W = 64;
  localparam WORD_W = `EB_LANE_W;
  localparam [3:0] SLICE_ID = SLICE;
  localparam [3:0] WORD_SPY_ADDR = 4'd4;
  localparam [3:0] WORD_SPY_DATA = 4'd5;
  localparam [CHANNEL_W-1:0] LAST_CHANNEL = CHANNELS - 1;
  localparam SOURCE_SAMPLE = 1'b0;
  localparam [7:0] POST_DEFAULT = 8'd16;

  // configuration decode
  wire cfg_lane = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) &&
      (cfg_addr[`EB_CFG_CHANNEL] == `EB_CFG_LANE_SLOT);
  wire addr_write = cfg_write && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_SPY_ADDR);
  wire addr_read = cfg_read && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_SPY_ADDR);
  wire data_read = cfg_read && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_SPY_DATA);

  // word address, crossing * 16 + channel, crossing 0 the oldest
  reg [ADDR_W-1:0] addr_reg;
  wire [SLOT_INDEX_W-1:0] addr_crossing = addr_reg[ADDR_W-1:CHANNEL_W];
  wire [CHANNEL_W-1:0] addr_channel = addr_reg[CHANNEL_W-1:0];
  wire [ADDR_W-1:0] addr_next = (addr_channel >= LAST_CHANNEL) ?
      {addr_crossing + 1'b1, {CHANNEL_W{1'b0}}} : {addr_crossing, addr_channel + 1'b1};

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_reg <= {ADDR_W{1'b0}};
    end else if (addr_write) begin
      if (cfg_wstrb[0]) begin
        addr_reg[7:0] <= cfg_wdata[7:0];
      end
      if (cfg_wstrb[1]) begin
        addr_reg[8] <= cfg_wdata[8];
      end
    end else if (data_read) begin
      addr_reg <= addr_next;
    end
  end

  // active settings
  reg source_active_reg;
  reg on_accept_active_reg;
  reg on_test_pulse_active_reg;
  reg [POST_W-1:0] post_active_reg;
  wire load = tag_22[`EB_TAG_VALID] && tag_22[`EB_TAG_COMMIT] &&
      (tag_22[`EB_TAG_PHASE] == {`EB_PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      source_active_reg        <= SOURCE_SAMPLE;
      on_accept_active_reg     <= 1'b0;
      on_test_pulse_active_reg <= 1'b0;
      post_active_reg          <= POST_DEFAULT;
    end else if (load) begin
      source_active_reg        <= spy_source;
      on_accept_active_reg     <= spy_on_accept;
      on_test_pulse_active_reg <= spy_on_test_pulse;
      post_active_reg          <= spy_post;
    end
  end

  // record tap
  wire record_sample = (source_active_reg == SOURCE_SAMPLE);
  wire [WORD_W-1:0] record_word = record_sample ? sample_word : result_word;
  wire record_valid = record_sample ? tag_24[`EB_TAG_VALID] : tag_79[`EB_TAG_VALID];
  wire record_commit = record_sample ? tag_24[`EB_TAG_COMMIT] : tag_79[`EB_TAG_COMMIT];
  wire [CHANNEL_W-1:0] record_channel = record_sample ? tag_24[`EB_TAG_PHASE] :
      tag_79[`EB_TAG_PHASE];
  // the ring holds 32 crossings, so only the low five index bits address it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] record_index = record_sample ? tag_24[`EB_TAG_INDEX] :
      tag_79[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SLOT_INDEX_W-1:0] record_slot = record_index[SLOT_INDEX_W-1:0];
  wire record_start = record_valid && (record_channel == {CHANNEL_W{1'b0}});

  // ring control
  reg running_reg;
  reg frozen_reg;
  reg wait_commit_reg;
  reg triggered_reg;
  reg [POST_W-1:0] post_count_reg;

  // A source change restarts the ring as an arm does, and the first crossing
  // of the new source is the commit crossing.
  wire source_change = load && (spy_source != source_active_reg);
  wire restart = spy_arm || source_change;
  wire trigger = spy_trigger || (on_accept_active_reg && acc_valid) ||
      (on_test_pulse_active_reg && tp_fire);

  wire start_allowed = !wait_commit_reg || record_commit;
  wire ring_open = !frozen_reg && (running_reg || (record_start && start_allowed));
  wire crossing_begin = record_start && ring_open;
  wire post_done = (post_count_reg == {POST_W{1'b0}});
  wire stop = crossing_begin && running_reg && triggered_reg && post_done;
  wire record = record_valid && ring_open && !stop;

  always @(posedge clk) begin
    if (!rst_n) begin
      running_reg     <= 1'b0;
      frozen_reg      <= 1'b0;
      wait_commit_reg <= 1'b0;
      triggered_reg   <= 1'b0;
      post_count_reg  <= {POST_W{1'b0}};
    end else if (restart) begin
      // an arm and a trigger in one cycle arm first
      running_reg     <= 1'b0;
      frozen_reg      <= 1'b0;
      wait_commit_reg <= source_change;
      triggered_reg   <= trigger;
      post_count_reg  <= post_active_reg;
    end else begin
      if (stop) begin
        running_reg   <= 1'b0;
        frozen_reg    <= 1'b1;
        triggered_reg <= 1'b0;
      end else if (crossing_begin) begin
        running_reg     <= 1'b1;
        wait_commit_reg <= 1'b0;
        if (triggered_reg && running_reg) begin
          post_count_reg <= post_count_reg - 1'b1;
        end
      end

      // the trigger crossing is the one the record tap shows now
      if (trigger && !triggered_reg && !frozen_reg) begin
        triggered_reg  <= 1'b1;
        post_count_reg <= post_active_reg;
      end
    end
  end

  // slots recorded since the last arm, and the slot after the newest one,
  // which SPY_ADDR calls crossing 0
  reg [SLOTS-1:0] slot_valid_reg;
  reg [SLOT_INDEX_W-1:0] oldest_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg  <= {SLOTS{1'b0}};
      oldest_slot_reg <= {SLOT_INDEX_W{1'b0}};
    end else begin
      if (restart) begin
        slot_valid_reg <= {SLOTS{1'b0}};
      end else if (record && record_start) begin
        slot_valid_reg[record_slot] <= 1'b1;
      end
      if (record) begin
        oldest_slot_reg <= record_slot + 1'b1;
      end
    end
  end

  // write stage
  reg write_en_reg;
  reg [RAM_ADDR_W-1:0] write_word_reg;
  reg [1:0] write_slot_reg;
  reg [WORD_W-1:0] write_data_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_en_reg <= 1'b0;
    end else begin
      write_en_reg <= record;
    end
  end

  always @(posedge clk) begin
    write_word_reg <= {record_slot, record_channel[3:2]};
    write_slot_reg <= record_channel[1:0];
    write_data_reg <= record_word;
  end

  wire [RAM_W-1:0] ram_wr_data = {4{write_data_reg}};
  wire [RAM_W-1:0] ram_wr_mask = {{(RAM_W - WORD_W) {1'b0}}, {WORD_W{1'b1}}} <<
      (write_slot_reg * WORD_W);

  // The ring is read only while frozen, and a stop or an arm takes effect
  // before the next decided write, so no read meets a write.
  wire [SLOT_INDEX_W-1:0] read_slot = oldest_slot_reg + addr_crossing;
  wire read_hit = frozen_reg && slot_valid_reg[read_slot] && (addr_channel <= LAST_CHANNEL);
  wire ram_rd_en = data_read && read_hit;
  wire [RAM_ADDR_W-1:0] ram_rd_addr = {read_slot, addr_channel[3:2]};
  wire [RAM_W-1:0] ram_rd_data;

  eb_ram_1r1w #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (RAM_W),
      .ADDR_WIDTH(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_en_reg),
      .wr_addr(write_word_reg),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // configuration read, SPY_DATA straight from the RAM output register
  reg [31:0] addr_rdata_reg;
  reg data_rdata_reg;
  reg [1:0] data_slot_reg;
  wire [WORD_W-1:0] spy_word = ram_rd_data[data_slot_reg*WORD_W+:WORD_W];

  always @(posedge clk) begin
    if (!rst_n) begin
      addr_rdata_reg <= 32'd0;
      data_rdata_reg <= 1'b0;
      data_slot_reg  <= 2'd0;
    end else begin
      addr_rdata_reg <= addr_read ? {{(32 - ADDR_W) {1'b0}}, addr_reg} : 32'd0;
      data_rdata_reg <= ram_rd_en;
      data_slot_reg  <= addr_channel[1:0];
    end
  end

  assign cfg_rdata = addr_rdata_reg |
      {{(32 - WORD_W) {1'b0}}, data_rdata_reg ? spy_word : {WORD_W{1'b0}}};

endmodule
