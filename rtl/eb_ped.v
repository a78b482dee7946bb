// Pedestal subtraction and tracking for the 15 channels of one slice.
// Every cycle the channel in phase subtracts its pedestal p from the aligned
// sample and builds its sample word. On empty crossings an enabled channel
// with an unmasked sample also updates its average a, and p steps one count
// towards a when a leaves the dead band. The tracker writes p and a back four
// cycles after the read, long before the channel comes round again.
`include "eb_defs.vh"

module eb_ped #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only the phase, empty, commit and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_22,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `EB_RAW_W-1:0] al_raw,
    input  wire                      al_mask,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [              31:0] cfg_wdata,
    // the top byte holds no pedestal field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [               3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] cfg_rdata,
    output wire [       `EB_D_W-1:0] ped_d,
    output wire                      ped_mask,
    output wire [     `EB_RAW_W-1:0] ped_raw,
    output wire [    `EB_LANE_W-1:0] sample_word,
    output wire                      setup_changed,
    output wire [   `EB_PHASE_W-1:0] setup_channel
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam RAW_W = `EB_RAW_W;
  localparam D_W = `EB_D_W;
  localparam FRAC_W = `EB_PED_FRAC_W;
  localparam AVG_W = `EB_PED_AVG_W;
  localparam SHIFT_W = `EB_PED_SHIFT_W;
  localparam BAND_W = `EB_PED_BAND_W;
  localparam [3:0] SLICE_ID = SLICE;

  // average arithmetic widths: the difference 256*raw - a and the band
  // limits scaled by 256 are signed
  localparam DIFF_W = AVG_W + 1;
  localparam LIMIT_W = RAW_W + 1;
  localparam COMPARE_W = AVG_W + 2;

  // PED_CONFIG fields
  localparam CONFIG_SHIFT_LSB = 0;
  localparam CONFIG_BAND_LSB = 8;
  localparam CONFIG_ENABLE_BIT = 16;

  integer i;

  // configuration bus decode
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire [3:0] cfg_word = cfg_addr[`EB_CFG_WORD];
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) && (cfg_channel < CHANNELS);
  wire cfg_write_hit = cfg_write && cfg_hit;

  // per-channel shadow settings
  reg [SHIFT_W-1:0] shadow_shift_reg[0:CHANNELS-1];
  reg [BAND_W-1:0] shadow_band_reg[0:CHANNELS-1];
  reg shadow_enable_reg[0:CHANNELS-1];
  reg [RAW_W-1:0] shadow_load_reg[0:CHANNELS-1];
  reg load_armed_reg[0:CHANNELS-1];
  reg [RAW_W-1:0] shadow_zs_reg[0:CHANNELS-1];

  // per-channel active settings
  reg [SHIFT_W-1:0] active_shift_reg[0:CHANNELS-1];
  reg [BAND_W-1:0] active_band_reg[0:CHANNELS-1];
  reg active_enable_reg[0:CHANNELS-1];
  reg [RAW_W-1:0] active_zs_reg[0:CHANNELS-1];

  // per-channel tracker state
  reg [RAW_W-1:0] pedestal_reg[0:CHANNELS-1];
  reg [AVG_W-1:0] average_reg[0:CHANNELS-1];

  // channel of the incoming sample
  wire [3:0] channel = tag_22[`EB_TAG_PHASE];
  wire channel_valid = tag_22[`EB_TAG_VALID] && (channel < CHANNELS);
  wire [3:0] index = channel_valid ? channel : 4'd0;
  wire commit = channel_valid && tag_22[`EB_TAG_COMMIT];
  wire load = commit && load_armed_reg[index];

  // settings in force for this crossing, new ones from the commit on
  wire [SHIFT_W-1:0] shift_now = commit ? shadow_shift_reg[index] : active_shift_reg[index];
  wire [BAND_W-1:0] band_now = commit ? shadow_band_reg[index] : active_band_reg[index];
  wire enable_now = commit ? shadow_enable_reg[index] : active_enable_reg[index];
  wire [RAW_W-1:0] zs_now = commit ? shadow_zs_reg[index] : active_zs_reg[index];

  wire [RAW_W-1:0] pedestal_now = load ? shadow_load_reg[index] : pedestal_reg[index];
  wire [AVG_W-1:0] average_now = load ? {shadow_load_reg[index], {FRAC_W{1'b0}}} : average_reg[index];
  wire track_now = channel_valid && tag_22[`EB_TAG_EMPTY] && enable_now && !al_mask;

  // shadow writes and commit
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        shadow_shift_reg[i]  <= {SHIFT_W{1'b0}};
        shadow_band_reg[i]   <= {BAND_W{1'b0}};
        shadow_enable_reg[i] <= 1'b0;
        shadow_load_reg[i]   <= {RAW_W{1'b0}};
        load_armed_reg[i]    <= 1'b0;
        shadow_zs_reg[i]     <= {RAW_W{1'b0}};
        active_shift_reg[i]  <= {SHIFT_W{1'b0}};
        active_band_reg[i]   <= {BAND_W{1'b0}};
        active_enable_reg[i] <= 1'b0;
        active_zs_reg[i]     <= {RAW_W{1'b0}};
      end
    end else begin
      if (commit) begin
        active_shift_reg[index]  <= shadow_shift_reg[index];
        active_band_reg[index]   <= shadow_band_reg[index];
        active_enable_reg[index] <= shadow_enable_reg[index];
        active_zs_reg[index]     <= shadow_zs_reg[index];
        load_armed_reg[index]    <= 1'b0;
      end

      // a write arms the load whatever its strobes, and wins over a commit
      if (cfg_write_hit) begin
        case (cfg_word)
          `EB_WORD_PED_CONFIG: begin
            if (cfg_wstrb[0]) shadow_shift_reg[cfg_channel] <= cfg_wdata[CONFIG_SHIFT_LSB+:SHIFT_W];
            if (cfg_wstrb[1]) shadow_band_reg[cfg_channel] <= cfg_wdata[CONFIG_BAND_LSB+:BAND_W];
            if (cfg_wstrb[2]) shadow_enable_reg[cfg_channel] <= cfg_wdata[CONFIG_ENABLE_BIT];
          end
          `EB_WORD_PED_LOAD: begin
            if (cfg_wstrb[0]) shadow_load_reg[cfg_channel][7:0] <= cfg_wdata[7:0];
            if (cfg_wstrb[1]) shadow_load_reg[cfg_channel][RAW_W-1:8] <= cfg_wdata[RAW_W-1:8];
            load_armed_reg[cfg_channel] <= 1'b1;
          end
          `EB_WORD_ZS_THR: begin
            if (cfg_wstrb[0]) shadow_zs_reg[cfg_channel][7:0] <= cfg_wdata[7:0];
            if (cfg_wstrb[1]) shadow_zs_reg[cfg_channel][RAW_W-1:8] <= cfg_wdata[RAW_W-1:8];
          end
          default: ;
        endcase
      end
    end
  end

  // setup change report, the cycle after the commit; ZS_THR does not count
  reg setup_changed_reg;
  reg [`EB_PHASE_W-1:0] setup_channel_reg;

  wire setup_differs = (shadow_shift_reg[index] != active_shift_reg[index]) ||
      (shadow_band_reg[index] != active_band_reg[index]) ||
      (shadow_enable_reg[index] != active_enable_reg[index]) || load_armed_reg[index];

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_changed_reg <= 1'b0;
      setup_channel_reg <= {`EB_PHASE_W{1'b0}};
    end else begin
      setup_changed_reg <= commit && setup_differs;
      setup_channel_reg <= (commit && setup_differs) ? index : {`EB_PHASE_W{1'b0}};
    end
  end

  assign setup_changed = setup_changed_reg;
  assign setup_channel = setup_channel_reg;

  // stage 1: read the channel
  reg [3:0] s1_channel_reg;
  reg [RAW_W-1:0] s1_raw_reg;
  reg s1_mask_reg;
  reg s1_track_reg;
  reg s1_load_reg;
  reg [RAW_W-1:0] s1_pedestal_reg;
  reg [AVG_W-1:0] s1_average_reg;
  reg [SHIFT_W-1:0] s1_shift_reg;
  reg [BAND_W-1:0] s1_band_reg;
  reg [RAW_W-1:0] s1_zs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      s1_channel_reg  <= 4'd0;
      s1_raw_reg      <= {RAW_W{1'b0}};
      s1_mask_reg     <= 1'b0;
      s1_track_reg    <= 1'b0;
      s1_load_reg     <= 1'b0;
      s1_pedestal_reg <= {RAW_W{1'b0}};
      s1_average_reg  <= {AVG_W{1'b0}};
      s1_shift_reg    <= {SHIFT_W{1'b0}};
      s1_band_reg     <= {BAND_W{1'b0}};
      s1_zs_reg       <= {RAW_W{1'b0}};
    end else begin
      s1_channel_reg  <= index;
      s1_raw_reg      <= al_raw;
      s1_mask_reg     <= al_mask;
      s1_track_reg    <= track_now;
      s1_load_reg     <= load;
      s1_pedestal_reg <= pedestal_now;
      s1_average_reg  <= average_now;
      s1_shift_reg    <= shift_now;
      s1_band_reg     <= band_now;
      s1_zs_reg       <= zs_now;
    end
  end

  // stage 2: subtraction, sample word, average difference, band limits
  reg [D_W-1:0] ped_d_reg;
  reg ped_mask_reg;
  reg [RAW_W-1:0] ped_raw_reg;
  reg [`EB_LANE_W-1:0] sample_word_reg;

  reg [3:0] s2_channel_reg;
  reg s2_track_reg;
  reg s2_load_reg;
  reg [RAW_W-1:0] s2_pedestal_reg;
  reg [AVG_W-1:0] s2_average_reg;
  reg signed [DIFF_W-1:0] s2_difference_reg;
  reg [SHIFT_W-1:0] s2_shift_reg;
  reg [LIMIT_W-1:0] s2_upper_reg;
  reg signed [LIMIT_W-1:0] s2_lower_reg;

  wire [D_W-1:0] difference_now = {1'b0, s1_raw_reg} - {1'b0, s1_pedestal_reg};
  wire above_now = s1_raw_reg >= s1_zs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ped_d_reg         <= {D_W{1'b0}};
      ped_mask_reg      <= 1'b0;
      ped_raw_reg       <= {RAW_W{1'b0}};
      sample_word_reg   <= {`EB_LANE_W{1'b0}};
      s2_channel_reg    <= 4'd0;
      s2_track_reg      <= 1'b0;
      s2_load_reg       <= 1'b0;
      s2_pedestal_reg   <= {RAW_W{1'b0}};
      s2_average_reg    <= {AVG_W{1'b0}};
      s2_difference_reg <= {DIFF_W{1'b0}};
      s2_shift_reg      <= {SHIFT_W{1'b0}};
      s2_upper_reg      <= {LIMIT_W{1'b0}};
      s2_lower_reg      <= {LIMIT_W{1'b0}};
    end else begin
      ped_d_reg <= s1_mask_reg ? {D_W{1'b0}} : difference_now;
      ped_mask_reg <= s1_mask_reg;
      ped_raw_reg <= s1_raw_reg;
      sample_word_reg[`EB_SAMPLE_RAW] <= s1_raw_reg;
      sample_word_reg[`EB_SAMPLE_MASK] <= s1_mask_reg;
      sample_word_reg[`EB_SAMPLE_ABOVE] <= above_now;

      s2_channel_reg <= s1_channel_reg;
      s2_track_reg <= s1_track_reg;
      s2_load_reg <= s1_load_reg;
      s2_pedestal_reg <= s1_pedestal_reg;
      s2_average_reg <= s1_average_reg;
      s2_difference_reg <= {1'b0, s1_raw_reg, {FRAC_W{1'b0}}} - {1'b0, s1_average_reg};
      s2_shift_reg <= s1_shift_reg;
      s2_upper_reg <= {1'b0, s1_pedestal_reg} + {{(LIMIT_W - BAND_W) {1'b0}}, s1_band_reg};
      s2_lower_reg <= {1'b0, s1_pedestal_reg} - {{(LIMIT_W - BAND_W) {1'b0}}, s1_band_reg};
    end
  end

  assign ped_d = ped_d_reg;
  assign ped_mask = ped_mask_reg;
  assign ped_raw = ped_raw_reg;
  assign sample_word = sample_word_reg;

  // stage 3: new average, neighbouring pedestal values
  reg [3:0] s3_channel_reg;
  reg s3_track_reg;
  reg s3_load_reg;
  reg [RAW_W-1:0] s3_pedestal_reg;
  reg [RAW_W-1:0] s3_pedestal_up_reg;
  reg [RAW_W-1:0] s3_pedestal_down_reg;
  reg [AVG_W-1:0] s3_average_reg;
  reg [LIMIT_W-1:0] s3_upper_reg;
  reg signed [LIMIT_W-1:0] s3_lower_reg;

  wire signed [DIFF_W-1:0] step_now = s2_difference_reg >>> s2_shift_reg;
  // The new average always lies between a and 256*raw, so its sign bit is
  // zero and only AVG_W bits are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [DIFF_W-1:0] average_sum = $signed({1'b0, s2_average_reg}) + step_now;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_channel_reg       <= 4'd0;
      s3_track_reg         <= 1'b0;
      s3_load_reg          <= 1'b0;
      s3_pedestal_reg      <= {RAW_W{1'b0}};
      s3_pedestal_up_reg   <= {RAW_W{1'b0}};
      s3_pedestal_down_reg <= {RAW_W{1'b0}};
      s3_average_reg       <= {AVG_W{1'b0}};
      s3_upper_reg         <= {LIMIT_W{1'b0}};
      s3_lower_reg         <= {LIMIT_W{1'b0}};
    end else begin
      s3_channel_reg       <= s2_channel_reg;
      s3_track_reg         <= s2_track_reg;
      s3_load_reg          <= s2_load_reg;
      s3_pedestal_reg      <= s2_pedestal_reg;
      s3_pedestal_up_reg   <= s2_pedestal_reg + 1'b1;
      s3_pedestal_down_reg <= s2_pedestal_reg - 1'b1;
      s3_average_reg       <= s2_track_reg ? average_sum[AVG_W-1:0] : s2_average_reg;
      s3_upper_reg         <= s2_upper_reg;
      s3_lower_reg         <= s2_lower_reg;
    end
  end

  // stage 4: dead band compare and write-back
  wire signed [COMPARE_W-1:0] average_compare = {2'b00, s3_average_reg};
  wire signed [COMPARE_W-1:0] upper_scaled = {1'b0, s3_upper_reg, {FRAC_W{1'b0}}};
  wire signed [COMPARE_W-1:0] lower_scaled = {
    s3_lower_reg[LIMIT_W-1], s3_lower_reg, {FRAC_W{1'b0}}
  };
  wire step_up = average_compare > upper_scaled;
  wire step_down = average_compare < lower_scaled;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        pedestal_reg[i] <= {RAW_W{1'b0}};
        average_reg[i]  <= {AVG_W{1'b0}};
      end
    end else if (s3_track_reg) begin
      average_reg[s3_channel_reg] <= s3_average_reg;
      if (step_up) pedestal_reg[s3_channel_reg] <= s3_pedestal_up_reg;
      else if (step_down) pedestal_reg[s3_channel_reg] <= s3_pedestal_down_reg;
      else pedestal_reg[s3_channel_reg] <= s3_pedestal_reg;
    end else if (s3_load_reg) begin
      average_reg[s3_channel_reg]  <= s3_average_reg;
      pedestal_reg[s3_channel_reg] <= s3_pedestal_reg;
    end
  end

  // configuration read
  reg [31:0] cfg_rdata_reg;
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    case (cfg_word)
      `EB_WORD_PED_CONFIG: begin
        read_value[CONFIG_SHIFT_LSB+:SHIFT_W] = shadow_shift_reg[cfg_channel];
        read_value[CONFIG_BAND_LSB+:BAND_W]   = shadow_band_reg[cfg_channel];
        read_value[CONFIG_ENABLE_BIT]         = shadow_enable_reg[cfg_channel];
      end
      `EB_WORD_PED_LOAD:    read_value[RAW_W-1:0] = shadow_load_reg[cfg_channel];
      `EB_WORD_PED_VALUE:   read_value[RAW_W-1:0] = pedestal_reg[cfg_channel];
      `EB_WORD_PED_AVERAGE: read_value[AVG_W-1:0] = average_reg[cfg_channel];
      `EB_WORD_ZS_THR:      read_value[RAW_W-1:0] = shadow_zs_reg[cfg_channel];
      default:              read_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) cfg_rdata_reg <= 32'd0;
    else if (cfg_read && cfg_hit) cfg_rdata_reg <= read_value;
    else cfg_rdata_reg <= 32'd0;
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
