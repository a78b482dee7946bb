// Alignment of one input lane. Words of a LOCKED lane are written two cycles
// after arrival into a 32-crossing align RAM, four 16-bit channel slots per
// word, with a mask bit decided at the write from parity and the channel's
// sticky flag. The word of crossing n, channel c is read at offset 20 from
// slot n minus the coarse delay and leaves at offset 22. A per-slot count of
// channels written while LOCKED, cleared when the slot's crossing is nominally
// due, marks every word that the lane did not deliver in lock as masked.
`include "eb_defs.vh"

module eb_align #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire [    `EB_LANE_W-1:0] s_lane_data,
    input  wire [     `EB_TAG_W-1:0] tag_0,
    // only phase, index, commit and valid are used from the read taps
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_20,
    input  wire [     `EB_TAG_W-1:0] tag_22,
    // The expected marker word follows the timing tag, which already counts
    // with the active orbit length, so the length itself is not needed here.
    input  wire [`EB_CROSSING_W-1:0] orbit_length,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      clear_flags,
    input  wire                      clear_counters,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // only the low two bytes hold fields of this unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] cfg_rdata,
    output wire [     `EB_RAW_W-1:0] al_raw,
    output wire                      al_mask,
    output wire                      lane_locked,
    output wire                      lane_error,
    output wire                      channel_error,
    output wire                      setup_changed,
    output wire [   `EB_PHASE_W-1:0] setup_channel
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam SELECT_SLOTS = 16;
  localparam SLOTS = 32;
  localparam RAM_DEPTH = 128;
  localparam RAM_ADDR_W = 7;
  localparam RAM_W = 64;
  localparam SLOT_W = 16;
  localparam DELAY_W = 4;
  localparam COUNT_W = 16;
  localparam [3:0] SLICE_ID = SLICE;
  localparam [1:0] LANE_LOCKED = 2'd2;

  // lane lock and word position
  wire [  `EB_RAW_W-1:0] word_raw;
  wire                   word_parity_error;
  wire                   word_locked;
  wire [`EB_PHASE_W-1:0] word_channel;
  // the RAM holds 32 crossings, so only the low five index bits address it
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] word_index;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   marker_error;
  wire [            1:0] lock_state;
  wire [`EB_PHASE_W-1:0] skew;

  eb_align_lock u_lock (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_lane_data      (s_lane_data),
      .tag_0            (tag_0),
      .word_raw         (word_raw),
      .word_parity_error(word_parity_error),
      .word_locked      (word_locked),
      .word_channel     (word_channel),
      .word_index       (word_index),
      .marker_error     (marker_error),
      .lock_state       (lock_state),
      .skew             (skew)
  );

  // write stage
  reg                   write_en_reg;
  reg [  `EB_RAW_W-1:0] write_raw_reg;
  reg                   write_parity_reg;
  reg [`EB_PHASE_W-1:0] write_channel_reg;
  reg [            4:0] write_slot_reg;
  reg                   marker_error_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      write_en_reg <= 1'b0;
      write_raw_reg <= {`EB_RAW_W{1'b0}};
      write_parity_reg <= 1'b0;
      write_channel_reg <= {`EB_PHASE_W{1'b0}};
      write_slot_reg <= 5'd0;
      marker_error_reg <= 1'b0;
    end else begin
      write_en_reg <= word_locked;
      write_raw_reg <= word_raw;
      write_parity_reg <= word_parity_error;
      write_channel_reg <= word_channel;
      write_slot_reg <= word_index[4:0];
      marker_error_reg <= marker_error;
    end
  end

  // configuration decode
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID);
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire [3:0] cfg_word = cfg_addr[`EB_CFG_WORD];
  wire cfg_lane = cfg_hit && (cfg_channel == `EB_CFG_LANE_SLOT);
  wire cfg_align = cfg_hit && (cfg_channel != `EB_CFG_LANE_SLOT) && (cfg_word == `EB_WORD_ALIGN);
  wire       cfg_status = cfg_hit && (cfg_channel != `EB_CFG_LANE_SLOT) &&
      (cfg_word == `EB_WORD_CH_STATUS);
  wire flag_clear_write = cfg_write && cfg_status && cfg_wstrb[0] && cfg_wdata[0];
  wire       lane_clear_write = cfg_write && cfg_lane && (cfg_word == `EB_WORD_LANE_STICKY) &&
      cfg_wstrb[0] && cfg_wdata[0];

  // per-channel settings and flags
  reg [CHANNELS*DELAY_W-1:0] delay_shadow_reg;
  reg [CHANNELS*DELAY_W-1:0] delay_active_reg;
  reg [CHANNELS-1:0] soft_mask_shadow_reg;
  reg [CHANNELS-1:0] soft_mask_active_reg;
  reg [CHANNELS-1:0] sticky_reg;

  // The tables are read with a 4-bit channel number, so a zero sixteenth
  // entry keeps every read inside the vector.
  wire [SELECT_SLOTS*DELAY_W-1:0] delay_shadow_table = {{DELAY_W{1'b0}}, delay_shadow_reg};
  wire [SELECT_SLOTS*DELAY_W-1:0] delay_active_table = {{DELAY_W{1'b0}}, delay_active_reg};
  wire [SELECT_SLOTS-1:0] soft_mask_shadow_table = {1'b0, soft_mask_shadow_reg};
  wire [SELECT_SLOTS-1:0] soft_mask_active_table = {1'b0, soft_mask_active_reg};
  wire [SELECT_SLOTS-1:0] sticky_table = {1'b0, sticky_reg};

  wire [`EB_PHASE_W-1:0] load_channel = tag_22[`EB_TAG_PHASE];
  wire load = tag_22[`EB_TAG_COMMIT] && tag_22[`EB_TAG_VALID];
  wire write_mask_bit = write_parity_reg || sticky_table[write_channel_reg];

  genvar ch;
  genvar slot;

  generate
    for (ch = 0; ch < CHANNELS; ch = ch + 1) begin : g_channel
      localparam [3:0] CHANNEL = ch;
      wire select = (cfg_channel == CHANNEL);
      wire clear = clear_flags || (flag_clear_write && select);
      wire error = write_en_reg && write_parity_reg && (write_channel_reg == CHANNEL);

      always @(posedge clk) begin
        if (!rst_n) begin
          delay_shadow_reg[ch*DELAY_W+:DELAY_W] <= {DELAY_W{1'b0}};
          delay_active_reg[ch*DELAY_W+:DELAY_W] <= {DELAY_W{1'b0}};
          soft_mask_shadow_reg[ch] <= 1'b0;
          soft_mask_active_reg[ch] <= 1'b0;
          sticky_reg[ch] <= 1'b0;
        end else begin
          // shadow write
          if (cfg_write && cfg_align && select) begin
            if (cfg_wstrb[0]) begin
              delay_shadow_reg[ch*DELAY_W+:DELAY_W] <= cfg_wdata[DELAY_W-1:0];
            end
            if (cfg_wstrb[1]) begin
              soft_mask_shadow_reg[ch] <= cfg_wdata[8];
            end
          end

          // commit of the channel in phase
          if (load && (load_channel == CHANNEL)) begin
            delay_active_reg[ch*DELAY_W+:DELAY_W] <= delay_shadow_reg[ch*DELAY_W+:DELAY_W];
            soft_mask_active_reg[ch] <= soft_mask_shadow_reg[ch];
          end

          // a clear in the cycle of a new parity error leaves the flag set
          sticky_reg[ch] <= (sticky_reg[ch] && !clear) || error;
        end
      end
    end
  endgenerate

  // per-slot count of channels written in lock
  reg [4*SLOTS-1:0] written_reg;
  wire slot_due = tag_0[`EB_TAG_VALID] && (tag_0[`EB_TAG_PHASE] == {`EB_PHASE_W{1'b0}});
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] due_index = tag_0[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] due_slot = due_index[4:0];

  generate
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
      localparam [4:0] SLOT = slot;

      always @(posedge clk) begin
        if (!rst_n) begin
          written_reg[slot*4+:4] <= 4'd0;
        end else if (write_en_reg && (write_slot_reg == SLOT)) begin
          written_reg[slot*4+:4] <= write_channel_reg + 1'b1;
        end else if (slot_due && (due_slot == SLOT)) begin
          written_reg[slot*4+:4] <= 4'd0;
        end
      end
    end
  endgenerate

  // align RAM
  wire [RAM_ADDR_W-1:0] ram_wr_addr = {write_slot_reg, write_channel_reg[3:2]};
  wire [SLOT_W-1:0] slot_word = {1'b0, write_mask_bit, write_raw_reg};
  wire [RAM_W-1:0] ram_wr_data = {4{slot_word}};
  wire [        RAM_W-1:0] ram_wr_mask = {{(RAM_W - SLOT_W) {1'b0}}, {SLOT_W{1'b1}}} <<
      (write_channel_reg[1:0] * SLOT_W);

  wire [`EB_PHASE_W-1:0] read_channel = tag_20[`EB_TAG_PHASE];
  wire read_en = tag_20[`EB_TAG_VALID];
  wire read_commit = tag_20[`EB_TAG_COMMIT];
  wire [      DELAY_W-1:0] read_delay = read_commit ?
      delay_shadow_table[read_channel*DELAY_W+:DELAY_W] :
      delay_active_table[read_channel*DELAY_W+:DELAY_W];
  wire read_soft_mask = read_commit ? soft_mask_shadow_table[read_channel] :
      soft_mask_active_table[read_channel];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] read_index = tag_20[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] read_slot = read_index[4:0] - {1'b0, read_delay};
  wire [RAM_ADDR_W-1:0] ram_rd_addr = {read_slot, read_channel[3:2]};
  wire [RAM_W-1:0] ram_rd_data;

  eb_ram_1r1w #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (RAM_W),
      .ADDR_WIDTH(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (write_en_reg),
      .wr_addr(ram_wr_addr),
      .wr_data(ram_wr_data),
      .wr_mask(ram_wr_mask),
      .rd_en  (read_en),
      .rd_addr(ram_rd_addr),
      .rd_data(ram_rd_data)
  );

  // Only the coarse delay counts as a setup change. The active copy loads at
  // tag_22, so at tag_20 it still holds the old delay.
  wire read_delay_changed = read_en && read_commit && (read_channel < CHANNELS) &&
      (delay_shadow_table[read_channel*DELAY_W+:DELAY_W] !=
       delay_active_table[read_channel*DELAY_W+:DELAY_W]);

  // read stage, offset 21
  reg setup_changed_reg;
  reg [`EB_PHASE_W-1:0] setup_channel_reg;
  reg read_en_reg;
  reg [`EB_PHASE_W-1:0] read_channel_reg;
  reg [4:0] read_slot_reg;
  reg read_soft_mask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_changed_reg <= 1'b0;
      setup_channel_reg <= {`EB_PHASE_W{1'b0}};
      read_en_reg <= 1'b0;
      read_channel_reg <= {`EB_PHASE_W{1'b0}};
      read_slot_reg <= 5'd0;
      read_soft_mask_reg <= 1'b0;
    end else begin
      setup_changed_reg <= read_delay_changed;
      setup_channel_reg <= read_delay_changed ? read_channel : {`EB_PHASE_W{1'b0}};
      read_en_reg <= read_en;
      read_channel_reg <= read_channel;
      read_slot_reg <= read_slot;
      read_soft_mask_reg <= read_soft_mask;
    end
  end

  // The slot count is looked up here rather than with the read, because it
  // no longer changes once the word has been written.
  wire read_valid = read_en_reg && (read_channel_reg < written_reg[read_slot_reg*4+:4]);

  // aligned word, offset 22
  // bit 15 of a slot is written as zero
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SLOT_W-1:0] read_word = ram_rd_data[read_channel_reg[1:0]*SLOT_W+:SLOT_W];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [`EB_RAW_W-1:0] al_raw_reg;
  reg al_mask_reg;

  // A slot the lane did not write in lock reads raw zero, so that no
  // unwritten RAM word reaches the outputs.
  always @(posedge clk) begin
    if (!rst_n) begin
      al_raw_reg  <= {`EB_RAW_W{1'b0}};
      al_mask_reg <= 1'b1;
    end else begin
      al_raw_reg  <= read_valid ? read_word[`EB_SAMPLE_RAW] : {`EB_RAW_W{1'b0}};
      al_mask_reg <= !read_valid || read_word[`EB_SAMPLE_MASK] || read_soft_mask_reg;
    end
  end

  // lane flag and saturating counters
  reg               lane_sticky_reg;
  reg [COUNT_W-1:0] parity_count_reg;
  reg [COUNT_W-1:0] marker_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      lane_sticky_reg  <= 1'b0;
      parity_count_reg <= {COUNT_W{1'b0}};
      marker_count_reg <= {COUNT_W{1'b0}};
    end else begin
      lane_sticky_reg <= (lane_sticky_reg && !(clear_flags || lane_clear_write)) || marker_error_reg;
      if (clear_counters) begin
        parity_count_reg <= {COUNT_W{1'b0}};
        marker_count_reg <= {COUNT_W{1'b0}};
      end else begin
        if (write_en_reg && write_parity_reg && (parity_count_reg != {COUNT_W{1'b1}})) begin
          parity_count_reg <= parity_count_reg + 1'b1;
        end
        if (marker_error_reg && (marker_count_reg != {COUNT_W{1'b1}})) begin
          marker_count_reg <= marker_count_reg + 1'b1;
        end
      end
    end
  end

  // configuration read
  reg [31:0] read_data;
  reg [31:0] cfg_rdata_reg;

  always @(*) begin
    read_data = 32'd0;
    if (cfg_lane) begin
      case (cfg_word)
        `EB_WORD_LANE_STATUS: read_data = {24'd0, skew, 2'd0, lock_state};
        `EB_WORD_LANE_ERRORS: read_data = {marker_count_reg, parity_count_reg};
        `EB_WORD_LANE_STICKY: read_data = {31'd0, lane_sticky_reg};
        default: read_data = 32'd0;
      endcase
    end else if (cfg_align) begin
      read_data = {
        23'd0,
        soft_mask_shadow_table[cfg_channel],
        4'd0,
        delay_shadow_table[cfg_channel*DELAY_W+:DELAY_W]
      };
    end else if (cfg_status) begin
      read_data = {30'd0, soft_mask_active_table[cfg_channel], sticky_table[cfg_channel]};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_rdata_reg <= 32'd0;
    end else begin
      cfg_rdata_reg <= cfg_read ? read_data : 32'd0;
    end
  end

  assign cfg_rdata = cfg_rdata_reg;
  assign al_raw = al_raw_reg;
  assign al_mask = al_mask_reg;
  assign lane_locked = (lock_state == LANE_LOCKED);
  assign lane_error = lane_sticky_reg;
  assign channel_error = |sticky_reg;
  assign setup_changed = setup_changed_reg;
  assign setup_channel = setup_channel_reg;

endmodule
