// Five-tap filter for the 15 channels of one slice, y[n] centred on crossing
// n. When d[n+2] of channel c arrives we read the channel's last four samples,
// masks and taints, shift the new sample in, and run the five taps through a
// two-stage multiply, an adder tree, the drop shift and the clip. The taps
// take the coefficients of one of four sets, the set of crossing n, which we
// pick a cycle ahead so that the wide set mux has a cycle of its own. The
// bunch-position correction joins the adder tree as corr * 2^drop, so y[n] is
// clip(s[n] - corr), and the uncorrected s[n] leaves beside it for learning.
// The set and the correction bit of y[n] leave with it.
`include "eb_defs.vh"

module eb_fir #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only the phase, commit, test-pulse, valid and set fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_23,
    input  wire [     `EB_TAG_W-1:0] tag_24,
    input  wire [     `EB_TAG_W-1:0] tag_53,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `EB_D_W-1:0] ped_d,
    input  wire                      ped_mask,
    input  wire                      ped_played,
    input  wire [    `EB_CORR_W-1:0] corr,
    input  wire                      corr_applied,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire                      cfg_set_write,
    input  wire                      cfg_set_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // the coefficient words leave bits 31:26 and 15:10 unused
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               3:0] cfg_wstrb,
    output wire [              31:0] cfg_rdata,
    output wire [       `EB_Y_W-1:0] fir_y,
    output wire                      fir_m5,
    output wire [    `EB_CORR_W-1:0] fir_s,
    output wire                      fir_t5,
    output wire [     `EB_SET_W-1:0] fir_set,
    output wire                      fir_corrected,
    output wire                      setup_changed,
    output wire [   `EB_PHASE_W-1:0] setup_channel
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam SETS = `EB_SETS;
  localparam SET_W = `EB_SET_W;
  localparam ENTRIES = CHANNELS * SETS;
  localparam ENTRY_W = 4 + SET_W;
  localparam TAPS = 5;
  localparam HISTORY = TAPS - 1;
  localparam D_W = `EB_D_W;
  localparam COEF_W = `EB_COEF_W;
  localparam COEFS_W = TAPS * COEF_W;
  localparam DROP_W = `EB_DROP_W;
  localparam SUM_W = `EB_FIR_SUM_W;
  localparam Y_W = `EB_Y_W;
  localparam CORR_W = `EB_CORR_W;
  localparam CSUM_W = `EB_CSUM_W;
  localparam CORR_SHIFT_W = CORR_W + (1 << DROP_W) - 1;
  localparam PRODUCT_W = D_W + COEF_W;
  localparam PAIR_W = PRODUCT_W + 1;
  localparam TRIPLE_W = PRODUCT_W + 2;
  localparam HISTORY_W = HISTORY * D_W;
  localparam [3:0] SLICE_ID = SLICE;

  // coefficient word fields
  localparam LOW_FIELD_LSB = 0;
  localparam HIGH_FIELD_LSB = 16;
  localparam DROP_LSB = 16;

  // a set entry holds a0 in its low bits up to a4 in its high bits
  localparam A0_LSB = 0;
  localparam A2_LSB = 2 * COEF_W;
  localparam A4_LSB = 4 * COEF_W;
  localparam [COEFS_W-1:0] SET_DEFAULT = {{(COEFS_W - A2_LSB - 1) {1'b0}}, 1'b1, {A2_LSB{1'b0}}};

  // cycles from the tap products to the output register
  localparam SIDE_DELAY = 5;

  // cycles from the correction input to the output register
  localparam CORR_DELAY = 4;

  // drop of a y in the cycle its correction arrives
  localparam CORR_DROP_STAGE = 1;

  integer i;
  integer k;

  // configuration bus decode, set 0 through the channel words
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire [3:0] cfg_word = cfg_addr[`EB_CFG_WORD];
  wire [SET_W-1:0] cfg_set = cfg_addr[`EB_SET_WORD_SET];
  wire [1:0] cfg_field = cfg_addr[`EB_SET_WORD_FIELD];
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) && (cfg_channel < CHANNELS);
  wire cfg_write_hit = cfg_write && cfg_hit;
  wire cfg_set_hit = cfg_hit && (cfg_set != 0) && (cfg_field != 2'd3);

  wire channel_coef_word = (cfg_word == `EB_WORD_COEF01) || (cfg_word == `EB_WORD_COEF23) ||
      (cfg_word == `EB_WORD_COEF4);
  wire coef_write = (cfg_write_hit && channel_coef_word) || (cfg_set_write && cfg_set_hit);
  wire [1:0] channel_field = (cfg_word == `EB_WORD_COEF01) ? `EB_SET_FIELD_COEF01 :
      (cfg_word == `EB_WORD_COEF23) ? `EB_SET_FIELD_COEF23 : `EB_SET_FIELD_COEF4;
  wire [1:0] write_field = cfg_set_write ? cfg_field : channel_field;
  wire [ENTRY_W-1:0] write_entry = {cfg_channel, cfg_set_write ? cfg_set : {SET_W{1'b0}}};

  // shadow and active coefficients by {channel, set}, drop by channel
  reg [COEFS_W-1:0] shadow_coef_reg[0:ENTRIES-1];
  reg [COEFS_W-1:0] active_coef_reg[0:ENTRIES-1];
  reg [DROP_W-1:0] shadow_drop_reg[0:CHANNELS-1];
  reg [DROP_W-1:0] active_drop_reg[0:CHANNELS-1];

  // per-channel history, newest sample in the low bits
  reg [HISTORY_W-1:0] history_d_reg[0:CHANNELS-1];
  reg [HISTORY-1:0] history_mask_reg[0:CHANNELS-1];
  reg [HISTORY-1:0] history_taint_reg[0:CHANNELS-1];

  // channel of the incoming sample
  wire [3:0] channel = tag_24[`EB_TAG_PHASE];
  wire channel_valid = tag_24[`EB_TAG_VALID] && (channel < CHANNELS);
  wire [3:0] index = channel_valid ? channel : 4'd0;
  wire commit = channel_valid && tag_24[`EB_TAG_COMMIT];

  // learning must not see masked, test-pulse or played-back samples
  wire taint = ped_mask || tag_24[`EB_TAG_TEST_PULSE] || ped_played;

  // shadow writes and commit of all four sets
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < ENTRIES; i = i + 1) begin
        shadow_coef_reg[i] <= SET_DEFAULT;
        active_coef_reg[i] <= SET_DEFAULT;
      end
      for (i = 0; i < CHANNELS; i = i + 1) begin
        shadow_drop_reg[i] <= {DROP_W{1'b0}};
        active_drop_reg[i] <= {DROP_W{1'b0}};
      end
    end else begin
      if (commit) begin
        for (k = 0; k < SETS; k = k + 1) begin
          active_coef_reg[{index, k[SET_W-1:0]}] <= shadow_coef_reg[{index, k[SET_W-1:0]}];
        end
        active_drop_reg[index] <= shadow_drop_reg[index];
      end

      if (coef_write) begin
        case (write_field)
          `EB_SET_FIELD_COEF01: begin
            if (cfg_wstrb[0]) shadow_coef_reg[write_entry][A0_LSB+:8] <= cfg_wdata[7:0];
            if (cfg_wstrb[1])
              shadow_coef_reg[write_entry][A0_LSB+8+:COEF_W-8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2]) shadow_coef_reg[write_entry][A0_LSB+COEF_W+:8] <= cfg_wdata[23:16];
            if (cfg_wstrb[3])
              shadow_coef_reg[write_entry][A0_LSB+COEF_W+8+:COEF_W-8] <=
                  cfg_wdata[HIGH_FIELD_LSB+COEF_W-1:24];
          end
          `EB_SET_FIELD_COEF23: begin
            if (cfg_wstrb[0]) shadow_coef_reg[write_entry][A2_LSB+:8] <= cfg_wdata[7:0];
            if (cfg_wstrb[1])
              shadow_coef_reg[write_entry][A2_LSB+8+:COEF_W-8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2]) shadow_coef_reg[write_entry][A2_LSB+COEF_W+:8] <= cfg_wdata[23:16];
            if (cfg_wstrb[3])
              shadow_coef_reg[write_entry][A2_LSB+COEF_W+8+:COEF_W-8] <=
                  cfg_wdata[HIGH_FIELD_LSB+COEF_W-1:24];
          end
          default: begin
            if (cfg_wstrb[0]) shadow_coef_reg[write_entry][A4_LSB+:8] <= cfg_wdata[7:0];
            if (cfg_wstrb[1])
              shadow_coef_reg[write_entry][A4_LSB+8+:COEF_W-8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2] && !cfg_set_write)
              shadow_drop_reg[cfg_channel] <= cfg_wdata[DROP_LSB+:DROP_W];
          end
        endcase
      end
    end
  end

  // Preselection, one cycle ahead: tag_23 is the coming tag_24, and tag_53
  // carries the crossing two before it, which is the centre crossing of the
  // coming y. A commit must take the shadow values, as it loads them.
  wire [3:0] next_channel = tag_23[`EB_TAG_PHASE];
  wire next_valid = tag_23[`EB_TAG_VALID] && (next_channel < CHANNELS);
  wire [3:0] next_index = next_valid ? next_channel : 4'd0;
  wire next_commit = next_valid && tag_23[`EB_TAG_COMMIT];
  wire [ENTRY_W-1:0] next_entry = {next_index, tag_53[`EB_TAG_SET]};

  reg [COEFS_W-1:0] preselect_coef_reg;
  reg [SET_W-1:0] preselect_set_reg;
  reg [SETS-1:0] set_differs_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      preselect_coef_reg <= SET_DEFAULT;
      preselect_set_reg  <= {SET_W{1'b0}};
      set_differs_reg    <= {SETS{1'b0}};
    end else begin
      preselect_coef_reg <= next_commit ? shadow_coef_reg[next_entry] : active_coef_reg[next_entry];
      preselect_set_reg <= tag_53[`EB_TAG_SET];
      for (k = 0; k < SETS; k = k + 1) begin
        set_differs_reg[k] <= shadow_coef_reg[{next_index, k[SET_W-1:0]}] !=
            active_coef_reg[{next_index, k[SET_W-1:0]}];
      end
    end
  end

  // history shift, only for tags made after reset
  wire [HISTORY_W-1:0] history_d_now = history_d_reg[index];
  wire [  HISTORY-1:0] history_mask_now = history_mask_reg[index];
  wire [  HISTORY-1:0] history_taint_now = history_taint_reg[index];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        history_d_reg[i]    <= {HISTORY_W{1'b0}};
        history_mask_reg[i] <= {HISTORY{1'b0}};
        history_taint_reg[i] <= {HISTORY{1'b0}};
      end
    end else if (channel_valid) begin
      history_d_reg[index]     <= {history_d_now[HISTORY_W-D_W-1:0], ped_d};
      history_mask_reg[index]  <= {history_mask_now[HISTORY-2:0], ped_mask};
      history_taint_reg[index] <= {history_taint_now[HISTORY-2:0], taint};
    end
  end

  // stage 1: tap samples and coefficients, a0 on the newest sample
  reg [D_W-1:0] tap_d_reg[0:TAPS-1];
  reg [COEF_W-1:0] tap_coef_reg[0:TAPS-1];
  reg [DROP_W-1:0] drop_pipe_reg[0:SIDE_DELAY-1];
  reg m5_pipe_reg[0:SIDE_DELAY-1];
  reg t5_pipe_reg[0:SIDE_DELAY-1];
  reg [SET_W-1:0] set_pipe_reg[0:SIDE_DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < TAPS; i = i + 1) begin
        tap_d_reg[i]    <= {D_W{1'b0}};
        tap_coef_reg[i] <= {COEF_W{1'b0}};
      end
      drop_pipe_reg[0] <= {DROP_W{1'b0}};
      m5_pipe_reg[0]   <= 1'b0;
      t5_pipe_reg[0]   <= 1'b0;
      set_pipe_reg[0]  <= {SET_W{1'b0}};
    end else begin
      tap_d_reg[0] <= ped_d;
      for (i = 1; i < TAPS; i = i + 1) tap_d_reg[i] <= history_d_now[(i-1)*D_W+:D_W];

      for (i = 0; i < TAPS; i = i + 1) tap_coef_reg[i] <= preselect_coef_reg[i*COEF_W+:COEF_W];
      drop_pipe_reg[0] <= commit ? shadow_drop_reg[index] : active_drop_reg[index];
      m5_pipe_reg[0]   <= ped_mask || (|history_mask_now);
      t5_pipe_reg[0]   <= taint || (|history_taint_now);
      set_pipe_reg[0]  <= preselect_set_reg;
    end
  end

  // drop, mask and taint follow the products
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 1; i < SIDE_DELAY; i = i + 1) begin
        drop_pipe_reg[i] <= {DROP_W{1'b0}};
        m5_pipe_reg[i]   <= 1'b0;
        t5_pipe_reg[i]   <= 1'b0;
        set_pipe_reg[i]  <= {SET_W{1'b0}};
      end
    end else begin
      for (i = 1; i < SIDE_DELAY; i = i + 1) begin
        drop_pipe_reg[i] <= drop_pipe_reg[i-1];
        m5_pipe_reg[i]   <= m5_pipe_reg[i-1];
        t5_pipe_reg[i]   <= t5_pipe_reg[i-1];
        set_pipe_reg[i]  <= set_pipe_reg[i-1];
      end
    end
  end

  // setup change report, the cycle after the commit
  reg setup_changed_reg;
  reg [`EB_PHASE_W-1:0] setup_channel_reg;

  // the set compares were made a cycle ahead for the same channel
  wire setup_differs = (|set_differs_reg) || (shadow_drop_reg[index] != active_drop_reg[index]);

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

  // stages 2 and 3: tap products
  wire [PRODUCT_W-1:0] product[0:TAPS-1];

  genvar tap;
  generate
    for (tap = 0; tap < TAPS; tap = tap + 1) begin : g_tap
      eb_fir_multiply u_multiply (
          .clk        (clk),
          .rst_n      (rst_n),
          .sample     (tap_d_reg[tap]),
          .coefficient(tap_coef_reg[tap]),
          .product    (product[tap])
      );
    end
  endgenerate

  // correction bit, to the output register
  reg [CORR_DELAY-1:0] applied_pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) applied_pipe_reg <= {CORR_DELAY{1'b0}};
    else applied_pipe_reg <= {applied_pipe_reg[CORR_DELAY-2:0], corr_applied};
  end

  // correction scaled by the drop of its y, beside the second multiply stage
  reg signed  [CORR_SHIFT_W-1:0] corr_shift_reg;

  wire signed [CORR_SHIFT_W-1:0] corr_wide = {{(CORR_SHIFT_W - CORR_W) {corr[CORR_W-1]}}, corr};

  always @(posedge clk) begin
    if (!rst_n) corr_shift_reg <= {CORR_SHIFT_W{1'b0}};
    else corr_shift_reg <= corr_wide <<< drop_pipe_reg[CORR_DROP_STAGE];
  end

  // stage 4: pair sums with and without the correction, and a sum of three
  // The corrected pair is a three-input add like sum234, so it is kept at
  // the width the corrected total needs and no wider.
  reg signed [  PAIR_W-1:0] sum01_reg;
  reg signed [  CSUM_W-1:0] corrected01_reg;
  reg signed [TRIPLE_W-1:0] sum234_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sum01_reg       <= {PAIR_W{1'b0}};
      corrected01_reg <= {CSUM_W{1'b0}};
      sum234_reg      <= {TRIPLE_W{1'b0}};
    end else begin
      corrected01_reg <= $signed(
          {{(CSUM_W - PRODUCT_W) {product[0][PRODUCT_W-1]}}, product[0]}
      ) + $signed(
          {{(CSUM_W - PRODUCT_W) {product[1][PRODUCT_W-1]}}, product[1]}
      ) - $signed(
          {{(CSUM_W - CORR_SHIFT_W) {corr_shift_reg[CORR_SHIFT_W-1]}}, corr_shift_reg}
      );
      sum01_reg <= $signed(
          {product[0][PRODUCT_W-1], product[0]}
      ) + $signed(
          {product[1][PRODUCT_W-1], product[1]}
      );
      sum234_reg <= $signed(
          {{2{product[2][PRODUCT_W-1]}}, product[2]}
      ) + $signed(
          {{2{product[3][PRODUCT_W-1]}}, product[3]}
      ) + $signed(
          {{2{product[4][PRODUCT_W-1]}}, product[4]}
      );
    end
  end

  // stage 5: totals of two, corrected and uncorrected
  // The fifth product joins in stage 4, where the sums are narrower, so that
  // the total is a plain two-input add. Three inputs here missed the clock.
  reg signed [SUM_W-1:0] total_reg;
  reg signed [CSUM_W-1:0] corrected_total_reg;

  wire signed [SUM_W-1:0] sum01_wide = {{(SUM_W - PAIR_W) {sum01_reg[PAIR_W-1]}}, sum01_reg};
  wire signed [SUM_W-1:0] sum234_wide = {{(SUM_W - TRIPLE_W) {sum234_reg[TRIPLE_W-1]}}, sum234_reg};
  wire signed [CSUM_W-1:0] sum234_corrected_wide = {
    {(CSUM_W - TRIPLE_W) {sum234_reg[TRIPLE_W-1]}}, sum234_reg
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      total_reg           <= {SUM_W{1'b0}};
      corrected_total_reg <= {CSUM_W{1'b0}};
    end else begin
      total_reg           <= sum01_wide + sum234_wide;
      corrected_total_reg <= corrected01_reg + sum234_corrected_wide;
    end
  end

  // stage 6: drop, clip of y and clamp of s
  reg [Y_W-1:0] fir_y_reg;
  reg fir_m5_reg;
  reg [CORR_W-1:0] fir_s_reg;
  reg fir_t5_reg;
  reg [SET_W-1:0] fir_set_reg;

  wire [DROP_W-1:0] output_drop = drop_pipe_reg[SIDE_DELAY-1];
  wire signed [CSUM_W-1:0] corrected_shifted = corrected_total_reg >>> output_drop;
  wire negative = corrected_total_reg[CSUM_W-1];
  wire overflow = |corrected_shifted[CSUM_W-1:Y_W];

  wire signed [SUM_W-1:0] total_shifted = total_reg >>> output_drop;
  wire s_negative = total_reg[SUM_W-1];
  wire [SUM_W-CORR_W:0] s_high = total_shifted[SUM_W-1:CORR_W-1];
  wire s_above = !s_negative && (|s_high);
  wire s_below = s_negative && !(&s_high);

  always @(posedge clk) begin
    if (!rst_n) begin
      fir_y_reg   <= {Y_W{1'b0}};
      fir_m5_reg  <= 1'b0;
      fir_s_reg   <= {CORR_W{1'b0}};
      fir_t5_reg  <= 1'b0;
      fir_set_reg <= {SET_W{1'b0}};
    end else begin
      if (negative) fir_y_reg <= {Y_W{1'b0}};
      else if (overflow) fir_y_reg <= {Y_W{1'b1}};
      else fir_y_reg <= corrected_shifted[Y_W-1:0];

      if (s_above) fir_s_reg <= `EB_CORR_MAX;
      else if (s_below) fir_s_reg <= `EB_CORR_MIN;
      else fir_s_reg <= total_shifted[CORR_W-1:0];

      fir_m5_reg  <= m5_pipe_reg[SIDE_DELAY-1];
      fir_t5_reg  <= t5_pipe_reg[SIDE_DELAY-1];
      fir_set_reg <= set_pipe_reg[SIDE_DELAY-1];
    end
  end

  assign fir_y = fir_y_reg;
  assign fir_m5 = fir_m5_reg;
  assign fir_s = fir_s_reg;
  assign fir_t5 = fir_t5_reg;
  assign fir_set = fir_set_reg;
  assign fir_corrected = applied_pipe_reg[CORR_DELAY-1];

  // configuration read, shadow values
  reg [31:0] cfg_rdata_reg;
  reg [31:0] read_value;

  wire [ENTRY_W-1:0] read_entry = {cfg_channel, cfg_set_read ? cfg_set : {SET_W{1'b0}}};
  wire [COEFS_W-1:0] read_coef = shadow_coef_reg[read_entry];
  wire read_hit = (cfg_read && cfg_hit && channel_coef_word) || (cfg_set_read && cfg_set_hit);
  wire [1:0] read_field = cfg_set_read ? cfg_field : channel_field;

  always @(*) begin
    read_value = 32'd0;
    case (read_field)
      `EB_SET_FIELD_COEF01: begin
        read_value[LOW_FIELD_LSB+:COEF_W]  = read_coef[A0_LSB+:COEF_W];
        read_value[HIGH_FIELD_LSB+:COEF_W] = read_coef[A0_LSB+COEF_W+:COEF_W];
      end
      `EB_SET_FIELD_COEF23: begin
        read_value[LOW_FIELD_LSB+:COEF_W]  = read_coef[A2_LSB+:COEF_W];
        read_value[HIGH_FIELD_LSB+:COEF_W] = read_coef[A2_LSB+COEF_W+:COEF_W];
      end
      default: begin
        read_value[LOW_FIELD_LSB+:COEF_W] = read_coef[A4_LSB+:COEF_W];
        if (!cfg_set_read) read_value[DROP_LSB+:DROP_W] = shadow_drop_reg[cfg_channel];
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) cfg_rdata_reg <= 32'd0;
    else if (read_hit) cfg_rdata_reg <= read_value;
    else cfg_rdata_reg <= 32'd0;
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
