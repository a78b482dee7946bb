// Input register and frame lock of one lane. Each word is registered with the
// timing tag of its arrival cycle and checked against the lock state: a marker
// in crossing 0 of an unlocked lane starts CHECK with the skew taken from the
// arrival phase, and the marker is then expected at crossing 0, phase skew of
// every orbit. The word leaves with its channel and crossing index counted
// from the last marker and the lock state after its own evaluation.
`include "eb_defs.vh"

module eb_align_lock (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [ `EB_LANE_W-1:0] s_lane_data,
    // only phase, crossing, index and sync are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `EB_TAG_W-1:0] tag_0,
    /* verilator lint_on UNUSEDSIGNAL */
    // evaluated word, one cycle after arrival
    output wire [  `EB_RAW_W-1:0] word_raw,
    output wire                   word_parity_error,
    output wire                   word_locked,
    output wire [`EB_PHASE_W-1:0] word_channel,
    output wire [`EB_INDEX_W-1:0] word_index,
    output wire                   marker_error,
    // status
    output wire [            1:0] lock_state,
    output wire [`EB_PHASE_W-1:0] skew
);

  localparam [1:0] LANE_UNLOCKED = 2'd0;
  localparam [1:0] LANE_CHECK = 2'd1;
  localparam [1:0] LANE_LOCKED = 2'd2;
  localparam [`EB_PHASE_W-1:0] LAST_CHANNEL = `EB_CHANNELS_PER_SLICE - 1;

  reg [ `EB_LANE_W-1:0] word_reg;
  reg                   sync_reg;
  reg                   crossing_zero_reg;
  reg [`EB_PHASE_W-1:0] phase_reg;
  reg [`EB_INDEX_W-1:0] index_reg;

  reg [            1:0] state_reg;
  reg [`EB_PHASE_W-1:0] skew_reg;
  reg [`EB_PHASE_W-1:0] channel_reg;
  reg [`EB_INDEX_W-1:0] count_index_reg;

  // input register with the arrival tag
  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {`EB_LANE_W{1'b0}};
      sync_reg <= 1'b0;
      crossing_zero_reg <= 1'b0;
      phase_reg <= {`EB_PHASE_W{1'b0}};
      index_reg <= {`EB_INDEX_W{1'b0}};
    end else begin
      word_reg <= s_lane_data;
      sync_reg <= tag_0[`EB_TAG_SYNC];
      crossing_zero_reg <= (tag_0[`EB_TAG_CROSSING] == {`EB_CROSSING_W{1'b0}});
      phase_reg <= tag_0[`EB_TAG_PHASE];
      index_reg <= tag_0[`EB_TAG_INDEX];
    end
  end

  // lock evaluation
  wire marker = word_reg[`EB_IN_MARKER];
  wire expected = crossing_zero_reg && (phase_reg == skew_reg);
  reg [1:0] state_next;
  reg error_now;
  reg restart;

  always @(*) begin
    state_next = state_reg;
    error_now = 1'b0;
    restart = 1'b0;
    if (!sync_reg) begin
      state_next = LANE_UNLOCKED;
    end else if (state_reg == LANE_UNLOCKED) begin
      if (marker && crossing_zero_reg) begin
        state_next = LANE_CHECK;
        restart = 1'b1;
      end else if (marker) begin
        error_now = 1'b1;
      end
    end else if (marker && expected) begin
      state_next = LANE_LOCKED;
      restart = 1'b1;
    end else if (marker || expected) begin
      state_next = LANE_UNLOCKED;
      error_now  = 1'b1;
    end
  end

  // word position counted from the marker
  wire [`EB_PHASE_W-1:0] channel_now = restart ? {`EB_PHASE_W{1'b0}} :
      ((channel_reg == LAST_CHANNEL) ? {`EB_PHASE_W{1'b0}} : channel_reg + 1'b1);
  wire [`EB_INDEX_W-1:0] index_now = restart ? index_reg :
      ((channel_reg == LAST_CHANNEL) ? count_index_reg + 1'b1 : count_index_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= LANE_UNLOCKED;
      skew_reg <= {`EB_PHASE_W{1'b0}};
      channel_reg <= LAST_CHANNEL;
      count_index_reg <= {`EB_INDEX_W{1'b0}};
    end else begin
      state_reg <= state_next;
      if (restart && (state_reg == LANE_UNLOCKED)) begin
        skew_reg <= phase_reg;
      end
      channel_reg <= channel_now;
      count_index_reg <= index_now;
    end
  end

  assign word_raw = word_reg[`EB_IN_RAW];
  assign word_parity_error = ^word_reg;
  assign word_locked = (state_next == LANE_LOCKED);
  assign word_channel = channel_now;
  assign word_index = index_now;
  assign marker_error = error_now;
  assign lock_state = state_reg;
  assign skew = skew_reg;

endmodule
