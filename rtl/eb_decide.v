// Decision for the 15 channels of a slice. The first stage compares y[n]
// with the channel's range thresholds, looks up the decision table with
// {range, peak, sat[n], sat[n+1]} and reads the zero test of the channel's
// final veto counter. The second passes the candidate through the veto. Both
// bits of the first stage leave on the pair link, and an odd slice in an
// oversampled crossing takes its candidate from the link of its primary.
`include "eb_defs.vh"

module eb_decide #(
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
    // only the phase, commit, valid and mode fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_76,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      peak,
    input  wire                      peak_mid,
    input  wire [       `EB_Y_W-1:0] peak_y,
    input  wire                      sat_now,
    input  wire                      sat_next,
    input  wire                      sat_pulse,
    input  wire [   `EB_TABLE_W-1:0] decision_table,
    input  wire [    `EB_VETO_W-1:0] veto,
    output wire                      dec_id,
    output wire                      dec_peak,
    output wire                      dec_sat,
    output wire                      dec_satpulse,
    output wire                      dec_mid,
    output wire                      m_link_cand,
    output wire                      m_link_veto_clear,
    // only an odd slice reads the link of its primary
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                      s_link_cand,
    input  wire                      s_link_veto_clear
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam Y_W = `EB_Y_W;
  localparam VETO_W = `EB_VETO_W;
  localparam TABLE_W = `EB_TABLE_W;
  localparam PHASE_W = `EB_PHASE_W;

  // RANGE_THR fields
  localparam MID_LSB = 0;
  localparam HIGH_LSB = 16;

  integer i;

  wire [PHASE_W-1:0] channel = tag_76[`EB_TAG_PHASE];
  wire tag_valid = tag_76[`EB_TAG_VALID];
  wire commit = tag_valid && tag_76[`EB_TAG_COMMIT];
  wire commit_globals = commit && (channel == {PHASE_W{1'b0}});

  // range thresholds, word 10
  wire [31:0] range_read;
  wire [31:0] range_shadow;
  wire [31:0] range_active;

  eb_chan_cfg #(
      .SLICE     (SLICE),
      .WORD      (`EB_WORD_RANGE_THR),
      .WIDTH     (32),
      .FIELD_MASK(32'hFFFF_FFFF),
      .DEFAULT   (32'h0000_0000)
  ) u_range (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .read_word     (range_read),
      .load          (commit),
      .load_channel  (channel),
      .select_channel(channel),
      .shadow_value  (range_shadow),
      .active_value  (range_active)
  );

  // The decision of crossing B already uses the new thresholds, and it is
  // compared in the cycle that loads them, so that cycle reads the shadow.
  wire [31:0] range_threshold = commit ? range_shadow : range_active;

  // active global settings
  reg [TABLE_W-1:0] table_active_reg;
  reg [VETO_W-1:0] veto_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_active_reg <= `EB_TABLE_DEFAULT;
      veto_active_reg  <= `EB_VETO_DEFAULT;
    end else if (commit_globals) begin
      table_active_reg <= decision_table;
      veto_active_reg  <= veto;
    end
  end

  // stage 1 registers
  reg valid_1_reg;
  reg [PHASE_W-1:0] channel_1_reg;
  reg candidate_1_reg;
  reg veto_clear_1_reg;
  reg peak_1_reg;
  reg mid_1_reg;
  reg sat_now_1_reg;
  reg sat_pulse_1_reg;

  // The table is read a cycle ahead of the veto, so channel 0 of crossing B
  // reads the shadow copy in the cycle that loads it.
  wire [TABLE_W-1:0] table_in_force = commit_globals ? decision_table : table_active_reg;

  wire above_high = peak_y >= range_threshold[HIGH_LSB+:Y_W];
  wire above_mid = peak_y >= range_threshold[MID_LSB+:Y_W];

  // The table is read for all four ranges beside the threshold compares, so
  // that only a three-way pick follows them. With the range code in the
  // index the lookup sat behind the compares, and the stage met the clock by
  // 0.4 ps in synthesis of the unit.
  wire [2:0] flags = {peak, sat_now, sat_next};
  wire candidate_low = table_in_force[{`EB_RANGE_LOW, flags}];
  wire candidate_mid = table_in_force[{`EB_RANGE_MID, flags}];
  wire candidate_high = table_in_force[{`EB_RANGE_HIGH, flags}];
  wire candidate_sat = table_in_force[{`EB_RANGE_SAT, flags}];
  reg candidate_range;

  always @(*) begin
    if (sat_pulse) begin
      candidate_range = candidate_sat;
    end else if (above_high) begin
      candidate_range = candidate_high;
    end else if (above_mid) begin
      candidate_range = candidate_mid;
    end else begin
      candidate_range = candidate_low;
    end
  end

  wire candidate_next = candidate_range && !peak_mid;

  // veto counters, one per channel
  reg [VETO_W-1:0] count_reg[0:CHANNELS-1];
  wire [VETO_W-1:0] count_next;
  wire count_written;

  // The counter of a channel was last written a crossing ago, so its zero
  // test is read here, a cycle early. After a first BCR in a phase-0 cycle
  // channel 0 is decided twice in a row, and the early read then takes the
  // value being written.
  wire [VETO_W-1:0] count_ahead = count_reg[channel];
  wire forward = count_written && (channel_1_reg == channel);
  wire veto_clear_next = forward ? (count_next == {VETO_W{1'b0}}) : (count_ahead == {VETO_W{1'b0}});

  // stage 1: candidate and veto zero test

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_1_reg <= 1'b0;
      channel_1_reg <= {PHASE_W{1'b0}};
      candidate_1_reg <= 1'b0;
      veto_clear_1_reg <= 1'b1;
      peak_1_reg <= 1'b0;
      mid_1_reg <= 1'b0;
      sat_now_1_reg <= 1'b0;
      sat_pulse_1_reg <= 1'b0;
    end else begin
      valid_1_reg <= tag_valid;
      channel_1_reg <= channel;
      candidate_1_reg <= candidate_next;
      veto_clear_1_reg <= veto_clear_next;
      peak_1_reg <= peak;
      mid_1_reg <= peak_mid;
      sat_now_1_reg <= sat_now;
      sat_pulse_1_reg <= sat_pulse;
    end
  end

  // stage 2: final veto
  wire candidate;

  generate
    if (SLICE % 2 == 1) begin : g_partner
      reg oversampled_1_reg;

      always @(posedge clk) begin
        if (!rst_n) oversampled_1_reg <= 1'b0;
        else oversampled_1_reg <= tag_76[`EB_TAG_OVERSAMPLED];
      end

      // In an oversampled crossing the partner takes the primary's candidate
      // that its primary's veto passes, through its own mask and counter.
      assign candidate = oversampled_1_reg ? (s_link_cand && s_link_veto_clear && !mid_1_reg) :
          candidate_1_reg;
    end else begin : g_primary
      assign candidate = candidate_1_reg;
    end
  endgenerate

  wire [VETO_W-1:0] count = count_reg[channel_1_reg];
  wire count_zero = veto_clear_1_reg;
  wire identified = valid_1_reg && candidate && count_zero;

  assign count_written = valid_1_reg;
  assign count_next = identified ? veto_active_reg : (count_zero ? {VETO_W{1'b0}} : count - 1'b1);

  // Only tags made after reset move the counters, so a crossing before
  // reset never vetoes one after it.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        count_reg[i] <= {VETO_W{1'b0}};
      end
    end else if (count_written) begin
      count_reg[channel_1_reg] <= count_next;
    end
  end

  // outputs
  reg dec_id_reg;
  reg dec_peak_reg;
  reg dec_sat_reg;
  reg dec_satpulse_reg;
  reg dec_mid_reg;
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      dec_id_reg <= 1'b0;
      dec_peak_reg <= 1'b0;
      dec_sat_reg <= 1'b0;
      dec_satpulse_reg <= 1'b0;
      dec_mid_reg <= 1'b0;
      cfg_rdata_reg <= 32'h0000_0000;
    end else begin
      dec_id_reg <= identified;
      dec_peak_reg <= peak_1_reg;
      dec_sat_reg <= sat_now_1_reg;
      dec_satpulse_reg <= sat_pulse_1_reg;
      dec_mid_reg <= mid_1_reg;
      cfg_rdata_reg <= range_read;
    end
  end

  assign dec_id = dec_id_reg;
  assign dec_peak = dec_peak_reg;
  assign dec_sat = dec_sat_reg;
  assign dec_satpulse = dec_satpulse_reg;
  assign dec_mid = dec_mid_reg;
  assign cfg_rdata = cfg_rdata_reg;
  assign m_link_cand = candidate_1_reg;
  assign m_link_veto_clear = veto_clear_1_reg;

endmodule
