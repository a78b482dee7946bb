// Five-tap filter for the 15 channels of one slice, y[n] centred on crossing
// n. When d[n+2] of channel c arrives we read the channel's last four samples,
// masks and taints, shift the new sample in, and run the five taps through a
// two-stage multiply, an adder tree, the drop shift and the clip. The
// bunch-position correction joins the adder tree as corr * 2^drop, so y[n] is
// clip(s[n] - corr), and the uncorrected s[n] leaves beside it for learning.
`include "eb_defs.vh"

module eb_fir #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only the phase, commit, test-pulse and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_24,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `EB_D_W-1:0] ped_d,
    input  wire                      ped_mask,
    input  wire                      ped_played,
    input  wire [    `EB_CORR_W-1:0] corr,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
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
    output wire                      setup_changed,
    output wire [   `EB_PHASE_W-1:0] setup_channel
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam TAPS = 5;
  localparam HISTORY = TAPS - 1;
  localparam D_W = `EB_D_W;
  localparam COEF_W = `EB_COEF_W;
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
  localparam [COEF_W-1:0] A2_DEFAULT = 1;

  // cycles from the tap products to the output register
  localparam SIDE_DELAY = 5;

  // drop of a y in the cycle its correction arrives
  localparam CORR_DROP_STAGE = 1;

  integer i;

  // configuration bus decode
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire [3:0] cfg_word = cfg_addr[`EB_CFG_WORD];
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) && (cfg_channel < CHANNELS);
  wire cfg_write_hit = cfg_write && cfg_hit;

  // per-channel shadow and active coefficients
  reg [COEF_W-1:0] shadow_a0_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] shadow_a1_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] shadow_a2_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] shadow_a3_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] shadow_a4_reg[0:CHANNELS-1];
  reg [DROP_W-1:0] shadow_drop_reg[0:CHANNELS-1];

  reg [COEF_W-1:0] active_a0_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] active_a1_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] active_a2_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] active_a3_reg[0:CHANNELS-1];
  reg [COEF_W-1:0] active_a4_reg[0:CHANNELS-1];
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

  // shadow writes and commit
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        shadow_a0_reg[i]   <= {COEF_W{1'b0}};
        shadow_a1_reg[i]   <= {COEF_W{1'b0}};
        shadow_a2_reg[i]   <= A2_DEFAULT;
        shadow_a3_reg[i]   <= {COEF_W{1'b0}};
        shadow_a4_reg[i]   <= {COEF_W{1'b0}};
        shadow_drop_reg[i] <= {DROP_W{1'b0}};
        active_a0_reg[i]   <= {COEF_W{1'b0}};
        active_a1_reg[i]   <= {COEF_W{1'b0}};
        active_a2_reg[i]   <= A2_DEFAULT;
        active_a3_reg[i]   <= {COEF_W{1'b0}};
        active_a4_reg[i]   <= {COEF_W{1'b0}};
        active_drop_reg[i] <= {DROP_W{1'b0}};
      end
    end else begin
      if (commit) begin
        active_a0_reg[index]   <= shadow_a0_reg[index];
        active_a1_reg[index]   <= shadow_a1_reg[index];
        active_a2_reg[index]   <= shadow_a2_reg[index];
        active_a3_reg[index]   <= shadow_a3_reg[index];
        active_a4_reg[index]   <= shadow_a4_reg[index];
        active_drop_reg[index] <= shadow_drop_reg[index];
      end

      if (cfg_write_hit) begin
        case (cfg_word)
          `EB_WORD_COEF01: begin
            if (cfg_wstrb[0]) shadow_a0_reg[cfg_channel][7:0] <= cfg_wdata[7:0];
            if (cfg_wstrb[1]) shadow_a0_reg[cfg_channel][COEF_W-1:8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2]) shadow_a1_reg[cfg_channel][7:0] <= cfg_wdata[23:16];
            if (cfg_wstrb[3])
              shadow_a1_reg[cfg_channel][COEF_W-1:8] <= cfg_wdata[HIGH_FIELD_LSB+COEF_W-1:24];
          end
          `EB_WORD_COEF23: begin
            if (cfg_wstrb[0]) shadow_a2_reg[cfg_channel][7:0] <= cfg_wdata[7:0];
            if (cfg_wstrb[1]) shadow_a2_reg[cfg_channel][COEF_W-1:8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2]) shadow_a3_reg[cfg_channel][7:0] <= cfg_wdata[23:16];
            if (cfg_wstrb[3])
              shadow_a3_reg[cfg_channel][COEF_W-1:8] <= cfg_wdata[HIGH_FIELD_LSB+COEF_W-1:24];
          end
          `EB_WORD_COEF4: begin
            if (cfg_wstrb[0]) shadow_a4_reg[cfg_channel][7:0] <= cfg_wdata[7:0];
            if (cfg_wstrb[1]) shadow_a4_reg[cfg_channel][COEF_W-1:8] <= cfg_wdata[COEF_W-1:8];
            if (cfg_wstrb[2]) shadow_drop_reg[cfg_channel] <= cfg_wdata[DROP_LSB+:DROP_W];
          end
          default: ;
        endcase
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

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < TAPS; i = i + 1) begin
        tap_d_reg[i]    <= {D_W{1'b0}};
        tap_coef_reg[i] <= {COEF_W{1'b0}};
      end
      drop_pipe_reg[0] <= {DROP_W{1'b0}};
      m5_pipe_reg[0]   <= 1'b0;
      t5_pipe_reg[0]   <= 1'b0;
    end else begin
      tap_d_reg[0] <= ped_d;
      for (i = 1; i < TAPS; i = i + 1) tap_d_reg[i] <= history_d_now[(i-1)*D_W+:D_W];

      tap_coef_reg[0]  <= commit ? shadow_a0_reg[index] : active_a0_reg[index];
      tap_coef_reg[1]  <= commit ? shadow_a1_reg[index] : active_a1_reg[index];
      tap_coef_reg[2]  <= commit ? shadow_a2_reg[index] : active_a2_reg[index];
      tap_coef_reg[3]  <= commit ? shadow_a3_reg[index] : active_a3_reg[index];
      tap_coef_reg[4]  <= commit ? shadow_a4_reg[index] : active_a4_reg[index];
      drop_pipe_reg[0] <= commit ? shadow_drop_reg[index] : active_drop_reg[index];
      m5_pipe_reg[0]   <= ped_mask || (|history_mask_now);
      t5_pipe_reg[0]   <= taint || (|history_taint_now);
    end
  end

  // drop, mask and taint follow the products
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 1; i < SIDE_DELAY; i = i + 1) begin
        drop_pipe_reg[i] <= {DROP_W{1'b0}};
        m5_pipe_reg[i]   <= 1'b0;
        t5_pipe_reg[i]   <= 1'b0;
      end
    end else begin
      for (i = 1; i < SIDE_DELAY; i = i + 1) begin
        drop_pipe_reg[i] <= drop_pipe_reg[i-1];
        m5_pipe_reg[i]   <= m5_pipe_reg[i-1];
        t5_pipe_reg[i]   <= t5_pipe_reg[i-1];
      end
    end
  end

  // setup change report, the cycle after the commit
  reg setup_changed_reg;
  reg [`EB_PHASE_W-1:0] setup_channel_reg;

  wire setup_differs = (shadow_a0_reg[index] != active_a0_reg[index]) ||
      (shadow_a1_reg[index] != active_a1_reg[index]) ||
      (shadow_a2_reg[index] != active_a2_reg[index]) ||
      (shadow_a3_reg[index] != active_a3_reg[index]) ||
      (shadow_a4_reg[index] != active_a4_reg[index]) ||
      (shadow_drop_reg[index] != active_drop_reg[index]);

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
      fir_y_reg  <= {Y_W{1'b0}};
      fir_m5_reg <= 1'b0;
      fir_s_reg  <= {CORR_W{1'b0}};
      fir_t5_reg <= 1'b0;
    end else begin
      if (negative) fir_y_reg <= {Y_W{1'b0}};
      else if (overflow) fir_y_reg <= {Y_W{1'b1}};
      else fir_y_reg <= corrected_shifted[Y_W-1:0];

      if (s_above) fir_s_reg <= `EB_CORR_MAX;
      else if (s_below) fir_s_reg <= `EB_CORR_MIN;
      else fir_s_reg <= total_shifted[CORR_W-1:0];

      fir_m5_reg <= m5_pipe_reg[SIDE_DELAY-1];
      fir_t5_reg <= t5_pipe_reg[SIDE_DELAY-1];
    end
  end

  assign fir_y  = fir_y_reg;
  assign fir_m5 = fir_m5_reg;
  assign fir_s  = fir_s_reg;
  assign fir_t5 = fir_t5_reg;

  // configuration read, shadow values
  reg [31:0] cfg_rdata_reg;
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    case (cfg_word)
      `EB_WORD_COEF01: begin
        read_value[LOW_FIELD_LSB+:COEF_W]  = shadow_a0_reg[cfg_channel];
        read_value[HIGH_FIELD_LSB+:COEF_W] = shadow_a1_reg[cfg_channel];
      end
      `EB_WORD_COEF23: begin
        read_value[LOW_FIELD_LSB+:COEF_W]  = shadow_a2_reg[cfg_channel];
        read_value[HIGH_FIELD_LSB+:COEF_W] = shadow_a3_reg[cfg_channel];
      end
      `EB_WORD_COEF4: begin
        read_value[LOW_FIELD_LSB+:COEF_W] = shadow_a4_reg[cfg_channel];
        read_value[DROP_LSB+:DROP_W]      = shadow_drop_reg[cfg_channel];
      end
      default: read_value = 32'd0;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) cfg_rdata_reg <= 32'd0;
    else if (cfg_read && cfg_hit) cfg_rdata_reg <= read_value;
    else cfg_rdata_reg <= 32'd0;
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
