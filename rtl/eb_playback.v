// Playback memory of one slice. Software loads up to 32 crossings of 15 sample
// words through PLAYBACK_ADDR and PLAYBACK_DATA, and while playback is enabled
// the word of crossing n, channel c replaces the aligned word at offset 22,
// taken from position n mod length. The RAM word of channels 4k to 4k+3 is read
// once, at tag_20 of channel 4k, and its output holds for the other three.
// Every sample up to the second crossing after the first BCR leaves masked,
// because the crossing that BCR cuts short would pair later results with
// the wrong channel for two crossings.
`include "eb_defs.vh"

module eb_playback #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only phase, crossing, commit, sync and valid are used from the taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_20,
    input  wire [     `EB_TAG_W-1:0] tag_22,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      playback_enable,
    input  wire [               4:0] playback_length,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // only the low two bytes hold fields of this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] cfg_rdata,
    input  wire [     `EB_RAW_W-1:0] al_raw,
    input  wire                      al_mask,
    output wire [     `EB_RAW_W-1:0] pb_raw,
    output wire                      pb_mask,
    output wire                      pb_played
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam POSITION_W = 5;
  localparam CHANNEL_W = `EB_PHASE_W;
  localparam ADDR_W = POSITION_W + CHANNEL_W;
  localparam RAM_DEPTH = 128;
  localparam RAM_ADDR_W = 7;
  localparam RAM_W = 64;
  localparam SLOT_W = 16;
  localparam [3:0] SLICE_ID = SLICE;
  localparam [3:0] WORD_PLAYBACK_ADDR = 4'd6;
  localparam [3:0] WORD_PLAYBACK_DATA = 4'd7;
  localparam [CHANNEL_W-1:0] LAST_CHANNEL = CHANNELS - 1;

  // configuration decode
  wire cfg_lane = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) &&
      (cfg_addr[`EB_CFG_CHANNEL] == `EB_CFG_LANE_SLOT);
  wire addr_write = cfg_write && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_PLAYBACK_ADDR);
  wire data_write = cfg_write && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_PLAYBACK_DATA);
  wire addr_read = cfg_read && cfg_lane && (cfg_addr[`EB_CFG_WORD] == WORD_PLAYBACK_ADDR);

  // word address, crossing * 16 + channel
  reg [ADDR_W-1:0] addr_reg;
  wire [POSITION_W-1:0] addr_crossing = addr_reg[ADDR_W-1:CHANNEL_W];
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
    end else if (data_write) begin
      addr_reg <= addr_next;
    end
  end

  // active settings
  reg enable_active_reg;
  reg [POSITION_W-1:0] length_active_reg;
  wire load = tag_22[`EB_TAG_VALID] && tag_22[`EB_TAG_COMMIT] &&
      (tag_22[`EB_TAG_PHASE] == {`EB_PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      enable_active_reg <= 1'b0;
      length_active_reg <= {POSITION_W{1'b0}};
    end else if (load) begin
      enable_active_reg <= playback_enable;
      length_active_reg <= playback_length;
    end
  end

  // position n mod length of the crossing at tag_20
  reg [POSITION_W-1:0] position_reg;
  reg [POSITION_W-1:0] position_next_reg;
  wire read_valid = tag_20[`EB_TAG_VALID];
  wire [CHANNEL_W-1:0] read_channel = tag_20[`EB_TAG_PHASE];
  wire read_start = read_valid && (read_channel == {CHANNEL_W{1'b0}});
  wire crossing_zero = (tag_20[`EB_TAG_CROSSING] == {`EB_CROSSING_W{1'b0}});
  wire [POSITION_W-1:0] position_now = !read_start ? position_reg :
      (crossing_zero ? {POSITION_W{1'b0}} : position_next_reg);

  // Crossing numbers only count up by one or restart at 0, so a counter
  // follows n mod length without a divider. Two crossing starts in a row
  // come only from a BCR, whose crossing is 0, so the one-cycle-late
  // successor is never used stale.
  always @(posedge clk) begin
    if (!rst_n) begin
      position_reg      <= {POSITION_W{1'b0}};
      position_next_reg <= {POSITION_W{1'b0}};
    end else begin
      position_reg <= position_now;
      position_next_reg <= (position_reg == length_active_reg) ? {POSITION_W{1'b0}} :
          position_reg + 1'b1;
    end
  end

  // The commit crossing takes the shadow enable, because the active copy
  // loads only at tag_22 of its channel 0.
  wire enable_now = tag_20[`EB_TAG_COMMIT] ? playback_enable : enable_active_reg;
  wire ram_rd_en = read_valid && enable_now && (read_channel[1:0] == 2'd0);
  wire [RAM_ADDR_W-1:0] ram_rd_addr = {position_now, read_channel[3:2]};
  wire [RAM_W-1:0] ram_rd_data;

  // software write, held while it meets the playback read of its word
  reg write_pending_reg;
  reg [RAM_ADDR_W-1:0] write_word_reg;
  reg [1:0] write_slot_reg;
  reg [1:0] write_bytes_reg;
  reg [SLOT_W-1:0] write_data_reg;
  wire write_blocked = ram_rd_en && (ram_rd_addr == write_word_reg);
  wire ram_wr_en = write_pending_reg && !write_blocked;
  wire [SLOT_W-1:0] write_bit_mask = {{8{write_bytes_reg[1]}}, {8{write_bytes_reg[0]}}};
  wire [RAM_W-1:0] ram_wr_data = {4{write_data_reg}};
  wire [RAM_W-1:0] ram_wr_mask = {{(RAM_W - SLOT_W) {1'b0}}, write_bit_mask} <<
      (write_slot_reg * SLOT_W);

  always @(posedge clk) begin
    if (!rst_n) begin
      write_pending_reg <= 1'b0;
    end else if (data_write) begin
      write_pending_reg <= 1'b1;
    end else if (ram_wr_en) begin
      write_pending_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (data_write) begin
      write_word_reg  <= {addr_crossing, addr_channel[3:2]};
      write_slot_reg  <= addr_channel[1:0];
      write_bytes_reg <= cfg_wstrb[1:0];
      write_data_reg  <= cfg_wdata[SLOT_W-1:0];
    end
  end

  eb_ram_1r1w #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (RAM_W),
      .ADDR_WIDTH(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_wr_en),
      .wr_addr(write_word_reg),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (ram_rd_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // read stage, offset 21
  reg use_read_reg;
  reg [1:0] read_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_read_reg  <= 1'b0;
      read_slot_reg <= 2'd0;
    end else begin
      use_read_reg  <= read_valid && enable_now;
      read_slot_reg <= read_channel[1:0];
    end
  end

  // playback word, offset 22
  // bit 15 of a playback word has no meaning
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] read_word = ram_rd_data[read_slot_reg*SLOT_W+:SLOT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  reg use_reg;
  reg [`EB_RAW_W-1:0] raw_reg;
  reg mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      use_reg  <= 1'b0;
      raw_reg  <= {`EB_RAW_W{1'b0}};
      mask_reg <= 1'b0;
    end else begin
      use_reg  <= use_read_reg;
      raw_reg  <= use_read_reg ? read_word[`EB_SAMPLE_RAW] : {`EB_RAW_W{1'b0}};
      mask_reg <= use_read_reg && read_word[`EB_SAMPLE_MASK];
    end
  end

  // crossings up to the second after the first BCR, counted at tag_20
  reg [1:0] starts_reg;
  reg unsettled_21_reg;
  reg unsettled_reg;

  wire sync_start = read_start && tag_20[`EB_TAG_SYNC];
  wire [1:0] starts_needed = sync_start ? 2'd2 : 2'd3;
  wire unsettled_now = !tag_20[`EB_TAG_SYNC] || (starts_reg < starts_needed);

  always @(posedge clk) begin
    if (!rst_n) begin
      starts_reg       <= 2'd0;
      unsettled_21_reg <= 1'b1;
      unsettled_reg    <= 1'b1;
    end else begin
      if (sync_start && (starts_reg != 2'd3)) begin
        starts_reg <= starts_reg + 2'd1;
      end
      unsettled_21_reg <= unsettled_now;
      unsettled_reg    <= unsettled_21_reg;
    end
  end

  // The select is a register, so the aligned word passes one multiplexer on
  // its way into eb_ped and the offset stays 22.
  assign pb_raw  = use_reg ? raw_reg : al_raw;
  assign pb_mask = (use_reg ? mask_reg : al_mask) || unsettled_reg;

  // played flag, offset 24 beside ped_d of the same sample
  reg played_23_reg;
  reg played_24_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      played_23_reg <= 1'b0;
      played_24_reg <= 1'b0;
    end else begin
      played_23_reg <= use_reg;
      played_24_reg <= played_23_reg;
    end
  end

  assign pb_played = played_24_reg;

  // configuration read
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_rdata_reg <= 32'd0;
    end else begin
      cfg_rdata_reg <= addr_read ? {{(32 - ADDR_W) {1'b0}}, addr_reg} : 32'd0;
    end
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
