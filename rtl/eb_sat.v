// Saturation identification for the 15 channels of a slice. Each crossing m
// of a channel is evaluated in three stages: the history read, the
// comparisons of raw[m], d[m-1] and d[m-2] with the active settings, and the
// start, veto and history update. That last stage knows sat[m-2], sat[m-1]
// and satpulse[m-2], which a delay line then brings to the decision of m-2.
`include "eb_defs.vh"

module eb_sat #(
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
    // only the phase, commit and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_24,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `EB_RAW_W-1:0] ped_raw,
    input  wire [       `EB_D_W-1:0] ped_d,
    input  wire                      ped_mask,
    input  wire [     `EB_RAW_W-1:0] sat_code,
    input  wire [    `EB_VETO_W-1:0] veto,
    output wire                      sat_now,
    output wire                      sat_next,
    output wire                      sat_pulse
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam RAW_W = `EB_RAW_W;
  localparam D_W = `EB_D_W;
  localparam VETO_W = `EB_VETO_W;
  localparam PHASE_W = `EB_PHASE_W;

  // SAT_THR fields
  localparam THRESHOLD_W = 30;
  localparam LOW_LSB = 0;
  localparam HIGH_LSB = 16;

  // Stage 3 handles crossing m at offset 26 and produces the flags of m-2,
  // which are due at offset 76 of m-2 (offset 46 of m), 20 registers later.
  localparam DELAY = `EB_OFF_ID_IN - `EB_OFF_PED_OUT - 2 - 2 * `EB_PHASES;

  integer i;

  wire [PHASE_W-1:0] channel = tag_24[`EB_TAG_PHASE];
  wire tag_valid = tag_24[`EB_TAG_VALID];
  wire commit = tag_valid && tag_24[`EB_TAG_COMMIT];
  wire commit_globals = commit && (channel == {PHASE_W{1'b0}});

  // saturation thresholds, word 9
  reg [PHASE_W-1:0] channel_1_reg;
  wire [31:0] threshold_read;
  /* verilator lint_off UNUSEDSIGNAL */
  // the shadow is only read over the bus, and bits 15:14 hold no field
  wire [THRESHOLD_W-1:0] threshold_shadow;
  wire [THRESHOLD_W-1:0] threshold_active;
  /* verilator lint_on UNUSEDSIGNAL */

  eb_chan_cfg #(
      .SLICE     (SLICE),
      .WORD      (`EB_WORD_SAT_THR),
      .WIDTH     (THRESHOLD_W),
      .FIELD_MASK(32'h3FFF_3FFF),
      .DEFAULT   (32'h0000_0000)
  ) u_threshold (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .read_word     (threshold_read),
      .load          (commit),
      .load_channel  (channel),
      .select_channel(channel_1_reg),
      .shadow_value  (threshold_shadow),
      .active_value  (threshold_active)
  );

  // The thresholds are 14-bit codes, so they compare as non-negative values.
  wire signed [D_W-1:0] threshold_low = {1'b0, threshold_active[LOW_LSB+:RAW_W]};
  wire signed [D_W-1:0] threshold_high = {1'b0, threshold_active[HIGH_LSB+:RAW_W]};

  // active global settings
  reg [RAW_W-1:0] code_active_reg;
  reg [VETO_W-1:0] veto_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      code_active_reg <= `EB_SAT_CODE_DEFAULT;
      veto_active_reg <= `EB_VETO_DEFAULT;
    end else if (commit_globals) begin
      code_active_reg <= sat_code;
      veto_active_reg <= veto;
    end
  end

  // channel history
  reg [3:0] samples_reg[0:CHANNELS-1];  // satsample[m-1] in bit 0 to [m-4] in bit 3
  reg [D_W-1:0] d_last_reg[0:CHANNELS-1];
  reg [D_W-1:0] d_previous_reg[0:CHANNELS-1];
  reg pending_reg[0:CHANNELS-1];  // a start at m-1 chose m
  reg [VETO_W-1:0] count_reg[0:CHANNELS-1];
  reg [1:0] sat_reg[0:CHANNELS-1];  // sat[m-1] in bit 0, sat[m-2] in bit 1

  // stage 1: input and history read
  reg valid_1_reg;
  reg [RAW_W-1:0] raw_1_reg;
  reg [D_W-1:0] d_in_1_reg;
  reg mask_1_reg;
  reg [3:0] samples_1_reg;
  reg [D_W-1:0] last_d_1_reg;
  reg [D_W-1:0] previous_d_1_reg;
  reg pending_1_reg;
  reg [VETO_W-1:0] count_1_reg;
  reg [1:0] sat_1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg   <= 1'b0;
      channel_1_reg <= {PHASE_W{1'b0}};
    end else begin
      valid_1_reg   <= tag_valid;
      channel_1_reg <= channel;
    end
  end

  always @(posedge clk) begin
    raw_1_reg <= ped_raw;
    d_in_1_reg <= ped_d;
    mask_1_reg <= ped_mask;
    samples_1_reg <= samples_reg[channel];
    last_d_1_reg <= d_last_reg[channel];
    previous_d_1_reg <= d_previous_reg[channel];
    pending_1_reg <= pending_reg[channel];
    count_1_reg <= count_reg[channel];
    sat_1_reg <= sat_reg[channel];
  end

  // stage 2: comparisons
  reg valid_2_reg;
  reg [PHASE_W-1:0] channel_2_reg;
  reg sample_2_reg;
  reg above_high_2_reg;
  reg above_low_2_reg;
  reg [D_W-1:0] d_in_2_reg;
  reg [3:0] samples_2_reg;
  reg [D_W-1:0] last_d_2_reg;
  reg pending_2_reg;
  reg [VETO_W-1:0] count_2_reg;
  reg [1:0] sat_2_reg;
  reg [VETO_W-1:0] veto_2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_2_reg   <= 1'b0;
      channel_2_reg <= {PHASE_W{1'b0}};
    end else begin
      valid_2_reg   <= valid_1_reg;
      channel_2_reg <= channel_1_reg;
    end
  end

  always @(posedge clk) begin
    sample_2_reg <= (raw_1_reg >= code_active_reg) && !mask_1_reg;
    above_high_2_reg <= $signed(last_d_1_reg) > threshold_high;
    above_low_2_reg <= $signed(previous_d_1_reg) > threshold_low;
    d_in_2_reg <= d_in_1_reg;
    samples_2_reg <= samples_1_reg;
    last_d_2_reg <= last_d_1_reg;
    pending_2_reg <= pending_1_reg;
    count_2_reg <= count_1_reg;
    sat_2_reg <= sat_1_reg;
  end

  // The veto value travels with the data because stage 3 of channel 14 of
  // crossing B-1 runs after the global load and must still see the old value.
  always @(posedge clk) begin
    if (!rst_n) begin
      veto_2_reg <= `EB_VETO_DEFAULT;
    end else begin
      veto_2_reg <= veto_active_reg;
    end
  end

  // stage 3: start, veto and history update
  wire start = sample_2_reg && !samples_2_reg[0] && (count_2_reg == {VETO_W{1'b0}});
  wire choose_now = above_high_2_reg && above_low_2_reg;
  wire sat_current = pending_2_reg || (start && choose_now);
  wire pulse_found = sample_2_reg || (|samples_2_reg);

  reg [VETO_W-1:0] count_next;

  always @(*) begin
    if (start) begin
      count_next = veto_2_reg;
    end else if (count_2_reg != {VETO_W{1'b0}}) begin
      count_next = count_2_reg - 1'b1;
    end else begin
      count_next = count_2_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        samples_reg[i] <= 4'b0000;
        d_last_reg[i] <= {D_W{1'b0}};
        d_previous_reg[i] <= {D_W{1'b0}};
        pending_reg[i] <= 1'b0;
        count_reg[i] <= {VETO_W{1'b0}};
        sat_reg[i] <= 2'b00;
      end
    end else if (valid_2_reg) begin
      samples_reg[channel_2_reg] <= {samples_2_reg[2:0], sample_2_reg};
      d_last_reg[channel_2_reg] <= d_in_2_reg;
      d_previous_reg[channel_2_reg] <= last_d_2_reg;
      pending_reg[channel_2_reg] <= start && !choose_now;
      count_reg[channel_2_reg] <= count_next;
      sat_reg[channel_2_reg] <= {sat_2_reg[0], sat_current};
    end
  end

  // delay to the decision of m-2
  reg [2:0] flags_reg[0:DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DELAY; i = i + 1) begin
        flags_reg[i] <= 3'b000;
      end
    end else begin
      flags_reg[0] <= {sat_2_reg[1], sat_2_reg[0], pulse_found};
      for (i = 1; i < DELAY; i = i + 1) begin
        flags_reg[i] <= flags_reg[i-1];
      end
    end
  end

  assign sat_now   = flags_reg[DELAY-1][2];
  assign sat_next  = flags_reg[DELAY-1][1];
  assign sat_pulse = flags_reg[DELAY-1][0];

  // read data
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_rdata_reg <= 32'h0000_0000;
    end else begin
      cfg_rdata_reg <= threshold_read;
    end
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
