// Calibration and result word for the 15 channels of a slice. The ET of
// crossing n is computed from y[n] as soon as it leaves the filter (settings
// read, offset subtraction, two half products, their sum, clip and noise cut)
// and parked in a per-channel register until the decision of n arrives. The
// last stage joins the two into the result word and tower ET. In an odd slice
// that stage sends the partner's time word instead in oversampled crossings.
`include "eb_defs.vh"

module eb_cal #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    output wire [              31:0] cfg_rdata,
    // only the phase, commit, valid and mode fields of the tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_60,
    input  wire [     `EB_TAG_W-1:0] tag_78,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `EB_Y_W-1:0] fir_y,
    input  wire                      dec_id,
    input  wire                      dec_peak,
    input  wire                      dec_sat,
    input  wire                      dec_satpulse,
    input  wire                      dec_mid,
    // the time of a partner, used in odd slices only
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `EB_TIME_T_W-1:0] time_t,
    input  wire                      time_ok,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [    `EB_LANE_W-1:0] result_word,
    output wire [      `EB_ET_W-1:0] tower_et
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam Y_W = `EB_Y_W;
  localparam ET_W = `EB_ET_W;
  localparam PHASE_W = `EB_PHASE_W;

  // CAL fields and arithmetic widths
  localparam CAL_W = 28;
  localparam OFFSET_LSB = 0;
  localparam SLOPE_LSB = 16;
  localparam SLOPE_W = 12;
  localparam SLOPE_LOW_W = SLOPE_W / 2;
  localparam SLOPE_HIGH_W = SLOPE_W - SLOPE_LOW_W;
  localparam DIFF_W = Y_W + 1;
  localparam HALF_W = Y_W + SLOPE_HIGH_W;
  localparam PRODUCT_W = Y_W + SLOPE_W;
  localparam SCALE_SHIFT = 8;
  localparam SCALED_W = PRODUCT_W - SCALE_SHIFT;

  wire [PHASE_W-1:0] channel = tag_60[`EB_TAG_PHASE];
  wire commit = tag_60[`EB_TAG_VALID] && tag_60[`EB_TAG_COMMIT];
  wire [PHASE_W-1:0] result_channel = tag_78[`EB_TAG_PHASE];

  // calibration, word 11, and noise cut, word 12
  reg [PHASE_W-1:0] channel_1_reg;
  wire [31:0] cal_read;
  wire [31:0] cut_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // the shadows are only read over the bus
  wire [CAL_W-1:0] cal_shadow;
  wire [ET_W-1:0] cut_shadow;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CAL_W-1:0] cal_active;
  wire [ET_W-1:0] cut_active;

  eb_chan_cfg #(
      .SLICE     (SLICE),
      .WORD      (`EB_WORD_CAL),
      .WIDTH     (CAL_W),
      .FIELD_MASK(32'h0FFF_FFFF),
      .DEFAULT   (32'h0100_0000)
  ) u_cal (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .read_word     (cal_read),
      .load          (commit),
      .load_channel  (channel),
      .select_channel(channel_1_reg),
      .shadow_value  (cal_shadow),
      .active_value  (cal_active)
  );

  eb_chan_cfg #(
      .SLICE     (SLICE),
      .WORD      (`EB_WORD_NOISE_CUT),
      .WIDTH     (ET_W),
      .FIELD_MASK(32'h0000_03FF),
      .DEFAULT   (32'h0000_0000)
  ) u_cut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .read_word     (cut_read),
      .load          (commit),
      .load_channel  (channel),
      .select_channel(channel_1_reg),
      .shadow_value  (cut_shadow),
      .active_value  (cut_active)
  );

  // stage 1: input
  reg [Y_W-1:0] y_1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_1_reg <= {PHASE_W{1'b0}};
    end else begin
      channel_1_reg <= channel;
    end
  end

  always @(posedge clk) begin
    y_1_reg <= fir_y;
  end

  // stage 2: settings of the channel
  reg [PHASE_W-1:0] channel_2_reg;
  reg [Y_W-1:0] y_2_reg;
  reg [Y_W-1:0] offset_2_reg;
  reg [SLOPE_W-1:0] slope_2_reg;
  reg [ET_W-1:0] cut_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_2_reg <= {PHASE_W{1'b0}};
    end else begin
      channel_2_reg <= channel_1_reg;
    end
  end

  always @(posedge clk) begin
    y_2_reg <= y_1_reg;
    offset_2_reg <= cal_active[OFFSET_LSB+:Y_W];
    slope_2_reg <= cal_active[SLOPE_LSB+:SLOPE_W];
    cut_2_reg <= cut_active;
  end

  // stage 3: offset subtraction
  reg [PHASE_W-1:0] channel_3_reg;
  reg negative_3_reg;
  reg [Y_W-1:0] magnitude_3_reg;
  reg [SLOPE_W-1:0] slope_3_reg;
  reg [ET_W-1:0] cut_3_reg;

  wire [DIFF_W-1:0] difference = {1'b0, y_2_reg} - {1'b0, offset_2_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_3_reg <= {PHASE_W{1'b0}};
    end else begin
      channel_3_reg <= channel_2_reg;
    end
  end

  // A negative difference gives a product of zero or below for every slope,
  // which clips to zero. The multiply therefore takes the low 16 bits as an
  // unsigned value and the sign goes straight to the clip.
  always @(posedge clk) begin
    negative_3_reg <= difference[DIFF_W-1];
    magnitude_3_reg <= difference[Y_W-1:0];
    slope_3_reg <= slope_2_reg;
    cut_3_reg <= cut_2_reg;
  end

  // stage 4: half products, slope = 64 * high + low
  reg [PHASE_W-1:0] channel_4_reg;
  reg negative_4_reg;
  reg [HALF_W-1:0] low_product_4_reg;
  reg [HALF_W-1:0] high_product_4_reg;
  reg [ET_W-1:0] cut_4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_4_reg <= {PHASE_W{1'b0}};
    end else begin
      channel_4_reg <= channel_3_reg;
    end
  end

  always @(posedge clk) begin
    negative_4_reg <= negative_3_reg;
    low_product_4_reg <= magnitude_3_reg * slope_3_reg[SLOPE_LOW_W-1:0];
    high_product_4_reg <= magnitude_3_reg * slope_3_reg[SLOPE_W-1:SLOPE_LOW_W];
    cut_4_reg <= cut_3_reg;
  end

  // stage 5: sum of the half products, scaled by 1/256
  reg [PHASE_W-1:0] channel_5_reg;
  reg negative_5_reg;
  reg [SCALED_W-1:0] scaled_5_reg;
  reg [ET_W-1:0] cut_5_reg;

  // the scale drops the low byte of the sum
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] product = {{SLOPE_LOW_W{1'b0}}, low_product_4_reg} +
      {high_product_4_reg, {SLOPE_LOW_W{1'b0}}};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      channel_5_reg <= {PHASE_W{1'b0}};
    end else begin
      channel_5_reg <= channel_4_reg;
    end
  end

  always @(posedge clk) begin
    negative_5_reg <= negative_4_reg;
    scaled_5_reg <= product[PRODUCT_W-1:SCALE_SHIFT];
    cut_5_reg <= cut_4_reg;
  end

  // stage 6: clip and noise cut
  wire overflow = |scaled_5_reg[SCALED_W-1:ET_W];
  reg [ET_W-1:0] clipped;

  always @(*) begin
    if (negative_5_reg) begin
      clipped = {ET_W{1'b0}};
    end else if (overflow) begin
      clipped = `EB_ET_MAX;
    end else begin
      clipped = scaled_5_reg[ET_W-1:0];
    end
  end

  wire [ET_W-1:0] energy = (clipped < cut_5_reg) ? {ET_W{1'b0}} : clipped;

  // Park the ET per channel. It is written at offset 65 and read at 78,
  // before the channel's next write at 80.
  reg [ET_W-1:0] energy_reg[0:CHANNELS-1];

  always @(posedge clk) begin
    energy_reg[channel_5_reg] <= energy;
  end

  // join with the decision
  wire [ET_W-1:0] parked_energy = energy_reg[result_channel];
  reg  [ET_W-1:0] et_field;

  always @(*) begin
    if (dec_mid) begin
      et_field = {ET_W{1'b0}};
    end else if (dec_id && dec_satpulse) begin
      et_field = `EB_ET_MAX;
    end else begin
      et_field = parked_energy;
    end
  end

  // Crossings from before reset leave as zero words.
  wire result_valid = tag_78[`EB_TAG_VALID];
  reg [`EB_LANE_W-1:0] result_next;

  always @(*) begin
    result_next = {`EB_LANE_W{1'b0}};
    result_next[`EB_RESULT_ET] = et_field;
    result_next[`EB_RESULT_ID] = dec_id;
    result_next[`EB_RESULT_PEAK] = dec_peak;
    result_next[`EB_RESULT_SATID] = dec_sat;
    result_next[`EB_RESULT_SATPULSE] = dec_satpulse;
    result_next[`EB_RESULT_MASK] = dec_mid;
  end

  // An odd slice sends the time word in oversampled crossings. Even slices
  // build none of it.
  wire time_select;
  wire [`EB_LANE_W-1:0] time_word;

  generate
    if ((SLICE % 2) == 1) begin : g_time
      wire timed = time_ok && dec_id;
      reg [`EB_LANE_W-1:0] word;

      always @(*) begin
        word = {`EB_LANE_W{1'b0}};
        word[`EB_TIME_T] = timed ? time_t : {`EB_TIME_T_W{1'b0}};
        word[`EB_TIME_TIMED] = timed;
        word[`EB_RESULT_ID] = dec_id;
        word[`EB_RESULT_MASK] = dec_mid;
      end

      assign time_select = tag_78[`EB_TAG_OVERSAMPLED];
      assign time_word   = word;
    end else begin : g_no_time
      assign time_select = 1'b0;
      assign time_word   = {`EB_LANE_W{1'b0}};
    end
  endgenerate

  reg [`EB_LANE_W-1:0] result_word_reg;
  reg [ET_W-1:0] tower_et_reg;
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      result_word_reg <= {`EB_LANE_W{1'b0}};
      tower_et_reg <= {ET_W{1'b0}};
      cfg_rdata_reg <= 32'h0000_0000;
    end else begin
      if (!result_valid) begin
        result_word_reg <= {`EB_LANE_W{1'b0}};
        tower_et_reg <= {ET_W{1'b0}};
      end else if (time_select) begin
        result_word_reg <= time_word;
        tower_et_reg <= time_word[`EB_RESULT_ET];
      end else begin
        result_word_reg <= result_next;
        tower_et_reg <= dec_id ? et_field : {ET_W{1'b0}};
      end
      cfg_rdata_reg <= cal_read | cut_read;
    end
  end

  assign result_word = result_word_reg;
  assign tower_et = tower_et_reg;
  assign cfg_rdata = cfg_rdata_reg;

endmodule
