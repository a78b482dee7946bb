// Gather banks and output framing. Tower ETs and the lane flags of crossing n
// are written at offset 79 into one of two banks, picked by the parity of the
// crossing index. At the header cycle every lane loads its payload from the
// bank of the frame's crossing, together with the jet elements and the total
// that eb_sum holds then, and the bank is free again before crossing n+2
// arrives. The object columns of eb_cluster hold crossing n from T0(n)+101 to
// T0(n)+115, so they are taken at the header cycle without a bank. The lanes
// leave from registers that load the word of the next cycle, paced by the
// phase that the timing unit will show then, so the first BCR may cut a frame
// short. After reset the lanes stay zero until the next phase 0.
`include "eb_defs.vh"

module eb_frame #(
    parameter NUM_SLICES = 16
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    input  wire [                                  `EB_PHASE_W-1:0] phase_next,
    // tag_79 steers the gather, tag_104 gives the header of the next cycle and
    // tag_105 picks the payload, so each one uses only some of its fields
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                    `EB_TAG_W-1:0] tag_79,
    input  wire [                                    `EB_TAG_W-1:0] tag_104,
    input  wire [                                    `EB_TAG_W-1:0] tag_105,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                          NUM_SLICES*`EB_ET_W-1:0] tower_et,
    // only the id, satpulse and mask flags of the result word are framed
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        NUM_SLICES*`EB_LANE_W-1:0] result_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    input  wire [                                  `EB_TOTAL_W-1:0] crossing_total,
    input  wire [             NUM_SLICES/4*`EB_OBJECT_COLUMN_W-1:0] object_column,
    output wire [                    3*NUM_SLICES/4*`EB_LANE_W-1:0] m_tower_data,
    output wire [                      NUM_SLICES/4*`EB_LANE_W-1:0] m_jet_data,
    output wire [                      NUM_SLICES/4*`EB_LANE_W-1:0] m_object_data,
    output wire                                                     m_lane_sof
);

  localparam ET_W = `EB_ET_W;
  localparam JET_W = `EB_JET_W;
  localparam TOTAL_W = `EB_TOTAL_W;
  localparam WORD_W = `EB_LANE_W;
  localparam PHASES = `EB_PHASES;
  localparam PAYLOAD_BITS = `EB_PAYLOAD_BITS;
  localparam CHANNELS = NUM_SLICES * `EB_CHANNELS_PER_SLICE;
  localparam TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam JET_LANES = NUM_SLICES / 4;
  localparam OBJECT_LANES = NUM_SLICES / 4;
  localparam COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam OBJECT_W = `EB_OBJECT_W;
  localparam SLOTS = `EB_OBJECT_SLOTS;
  localparam TOWERS_PER_LANE = `EB_TOWERS_PER_LANE;
  localparam JETS_PER_LANE = `EB_JETS_PER_LANE;
  localparam CHANNELS_PER_JET_LANE = 4 * JETS_PER_LANE;
  localparam [`EB_PHASE_W-1:0] LAST_PHASE = PHASES - 1;

  // tower lane flags, kept per lane in the banks
  localparam FLAG_ID = 0;
  localparam FLAG_ID_SAT = 1;
  localparam FLAG_MID = 2;
  localparam TOWER_FLAGS = 3;

  // payload bits below the towers or the jet elements
  localparam PAYLOAD_TOWER_MID = 7;
  localparam PAYLOAD_TOWER_ID_SAT = 6;
  localparam PAYLOAD_TOWER_ID = 5;
  localparam PAYLOAD_TOWER_OVERSAMPLED = 4;
  localparam PAYLOAD_TOTAL_LSB = 4;
  localparam PAYLOAD_JET_MID = 3;
  localparam PAYLOAD_JET_FULL = 2;
  localparam PAYLOAD_TOTAL_FULL = 1;
  localparam PAYLOAD_COLUMN_LSB = PAYLOAD_BITS - COLUMN_W;
  localparam PAYLOAD_OBJECT_MID = 3;
  localparam PAYLOAD_OBJECT_SAT = 2;
  localparam PAYLOAD_OBJECT_OVERSAMPLED = 1;

  // gather side
  wire [`EB_PHASE_W-1:0] gather_phase = tag_79[`EB_TAG_PHASE];
  // banks are picked by the parity of the index alone
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] gather_index = tag_79[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire gather_bank = gather_index[0];
  wire gather_first = (gather_phase == 0);

  wire [PHASES-1:0] gather_hot;

  genvar p;
  generate
    for (p = 0; p < PHASES; p = p + 1) begin : gen_phase
      localparam [`EB_PHASE_W-1:0] PHASE = p;
      assign gather_hot[p] = (gather_phase == PHASE);
    end
  endgenerate

  // flags of the channels in phase
  reg [TOWER_LANES*TOWER_FLAGS-1:0] tower_flag_in;
  reg [JET_LANES-1:0] jet_mid_in;

  integer channel;
  integer slice;
  integer lane;

  always @(*) begin
    tower_flag_in = {TOWER_LANES * TOWER_FLAGS{1'b0}};
    jet_mid_in = {JET_LANES{1'b0}};
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      slice = channel / PHASES;
      lane  = channel / TOWERS_PER_LANE;
      if (gather_hot[channel%PHASES]) begin
        tower_flag_in[lane*TOWER_FLAGS+FLAG_ID] =
            tower_flag_in[lane*TOWER_FLAGS+FLAG_ID] |
            result_word[slice*WORD_W+`EB_RESULT_ID];
        tower_flag_in[lane*TOWER_FLAGS+FLAG_ID_SAT] =
            tower_flag_in[lane*TOWER_FLAGS+FLAG_ID_SAT] |
            (result_word[slice*WORD_W+`EB_RESULT_ID] & result_word[slice*WORD_W+`EB_RESULT_SATPULSE]);
        tower_flag_in[lane*TOWER_FLAGS+FLAG_MID] =
            tower_flag_in[lane*TOWER_FLAGS+FLAG_MID] |
            result_word[slice*WORD_W+`EB_RESULT_MASK];
        jet_mid_in[channel/CHANNELS_PER_JET_LANE] =
            jet_mid_in[channel/CHANNELS_PER_JET_LANE] |
            result_word[slice*WORD_W+`EB_RESULT_MASK];
      end
    end
  end

  // Two plain vectors rather than a two-word array, so that synthesis does not
  // take the 4,800 bits of the large build for a memory.
  reg [CHANNELS*ET_W-1:0] tower_bank0_reg;
  reg [CHANNELS*ET_W-1:0] tower_bank1_reg;
  reg [TOWER_LANES*TOWER_FLAGS-1:0] tower_flag_reg[0:1];
  reg [JET_LANES-1:0] jet_mid_reg[0:1];

  always @(posedge clk) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (gather_hot[channel%PHASES]) begin
        if (gather_bank) begin
          tower_bank1_reg[channel*ET_W+:ET_W] <= tower_et[(channel/PHASES)*ET_W+:ET_W];
        end else begin
          tower_bank0_reg[channel*ET_W+:ET_W] <= tower_et[(channel/PHASES)*ET_W+:ET_W];
        end
      end
    end
    if (gather_first) begin
      tower_flag_reg[gather_bank] <= tower_flag_in;
      jet_mid_reg[gather_bank] <= jet_mid_in;
    end else begin
      tower_flag_reg[gather_bank] <= tower_flag_reg[gather_bank] | tower_flag_in;
      jet_mid_reg[gather_bank] <= jet_mid_reg[gather_bank] | jet_mid_in;
    end
  end

  // frame side
  wire frame_start_next = (phase_next == 0);
  wire frame_end_next = (phase_next == LAST_PHASE);
  reg  sof_reg;
  reg  framing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      sof_reg <= 1'b0;
      framing_reg <= 1'b0;
    end else begin
      sof_reg <= frame_start_next;
      if (frame_start_next) begin
        framing_reg <= 1'b1;
      end
    end
  end

  wire frame_start = sof_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] frame_index = tag_105[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire frame_bank = frame_index[0];
  wire frame_valid = tag_105[`EB_TAG_VALID] & tag_105[`EB_TAG_SYNC];
  wire frame_oversampled = tag_105[`EB_TAG_OVERSAMPLED];

  // header of the next cycle, common to every lane
  wire header_valid_next = tag_104[`EB_TAG_VALID] & tag_104[`EB_TAG_SYNC];
  wire [WORD_W-1:0] header_word_next;

  assign header_word_next[`EB_HEADER_CROSSING] = tag_104[`EB_TAG_CROSSING];
  assign header_word_next[`EB_HEADER_NOT_VALID] = ~header_valid_next;
  assign header_word_next[`EB_HEADER_TEST_PULSE] = tag_104[`EB_TAG_TEST_PULSE];
  assign header_word_next[`EB_HEADER_EMPTY] = tag_104[`EB_TAG_EMPTY];
  assign header_word_next[`EB_HEADER_COMMIT] = tag_104[`EB_TAG_COMMIT];

  // payloads from the bank of the frame's crossing
  wire [CHANNELS*ET_W-1:0] frame_towers = frame_bank ? tower_bank1_reg : tower_bank0_reg;
  wire [TOWER_LANES*TOWER_FLAGS-1:0] frame_tower_flags = tower_flag_reg[frame_bank];
  wire [JET_LANES-1:0] frame_jet_mid = jet_mid_reg[frame_bank];
  wire total_full = (crossing_total == `EB_TOTAL_MAX);

  reg [TOWER_LANES*PAYLOAD_BITS-1:0] tower_payload;
  reg [JET_LANES*PAYLOAD_BITS-1:0] jet_payload;
  reg [JET_LANES-1:0] jet_any_full;

  integer item;

  // The first tower or jet element of a lane is the most significant.
  always @(*) begin
    tower_payload = {TOWER_LANES * PAYLOAD_BITS{1'b0}};
    for (lane = 0; lane < TOWER_LANES; lane = lane + 1) begin
      for (item = 0; item < TOWERS_PER_LANE; item = item + 1) begin
        tower_payload[(lane+1)*PAYLOAD_BITS-(item+1)*ET_W+:ET_W] =
            frame_towers[(lane*TOWERS_PER_LANE+item)*ET_W+:ET_W];
      end
      tower_payload[lane*PAYLOAD_BITS+PAYLOAD_TOWER_MID] = frame_tower_flags[lane*TOWER_FLAGS+FLAG_MID];
      tower_payload[lane*PAYLOAD_BITS+PAYLOAD_TOWER_ID_SAT] = frame_tower_flags[lane*TOWER_FLAGS+FLAG_ID_SAT];
      tower_payload[lane*PAYLOAD_BITS+PAYLOAD_TOWER_ID] = frame_tower_flags[lane*TOWER_FLAGS+FLAG_ID];
      tower_payload[lane*PAYLOAD_BITS+PAYLOAD_TOWER_OVERSAMPLED] = frame_oversampled;
    end
  end

  always @(*) begin
    jet_payload  = {JET_LANES * PAYLOAD_BITS{1'b0}};
    jet_any_full = {JET_LANES{1'b0}};
    for (lane = 0; lane < JET_LANES; lane = lane + 1) begin
      for (item = 0; item < JETS_PER_LANE; item = item + 1) begin
        jet_payload[(lane+1)*PAYLOAD_BITS-(item+1)*JET_W+:JET_W] =
            jet_element[(lane*JETS_PER_LANE+item)*JET_W+:JET_W];
        jet_any_full[lane] = jet_any_full[lane] |
            (jet_element[(lane*JETS_PER_LANE+item)*JET_W+:JET_W] == `EB_JET_MAX);
      end
      jet_payload[lane*PAYLOAD_BITS+PAYLOAD_TOTAL_LSB+:TOTAL_W] = crossing_total;
      jet_payload[lane*PAYLOAD_BITS+PAYLOAD_JET_MID] = frame_jet_mid[lane];
      jet_payload[lane*PAYLOAD_BITS+PAYLOAD_JET_FULL] = jet_any_full[lane];
      jet_payload[lane*PAYLOAD_BITS+PAYLOAD_TOTAL_FULL] = total_full;
    end
  end

  // Object lane j shares the mid flag of jet lane j, which covers the same
  // 60 channels.
  reg [OBJECT_LANES*PAYLOAD_BITS-1:0] object_payload;
  reg [OBJECT_LANES-1:0] object_any_sat;

  integer slot;

  always @(*) begin
    object_payload = {OBJECT_LANES * PAYLOAD_BITS{1'b0}};
    object_any_sat = {OBJECT_LANES{1'b0}};
    for (lane = 0; lane < OBJECT_LANES; lane = lane + 1) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        object_any_sat[lane] = object_any_sat[lane] |
            object_column[lane*COLUMN_W+slot*OBJECT_W+`EB_OBJECT_SAT];
      end
      object_payload[lane*PAYLOAD_BITS+PAYLOAD_COLUMN_LSB+:COLUMN_W] =
          object_column[lane*COLUMN_W+:COLUMN_W];
      object_payload[lane*PAYLOAD_BITS+PAYLOAD_OBJECT_MID] = frame_jet_mid[lane];
      object_payload[lane*PAYLOAD_BITS+PAYLOAD_OBJECT_SAT] = object_any_sat[lane];
      object_payload[lane*PAYLOAD_BITS+PAYLOAD_OBJECT_OVERSAMPLED] = frame_oversampled;
    end
  end

  // output lanes
  genvar t, j, o;
  generate
    for (t = 0; t < TOWER_LANES; t = t + 1) begin : gen_tower_lane
      eb_frame_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .frame_start     (frame_start),
          .frame_start_next(frame_start_next),
          .frame_end_next  (frame_end_next),
          .framing         (framing_reg),
          .frame_valid     (frame_valid),
          .header_word_next(header_word_next),
          .s_payload       (tower_payload[t*PAYLOAD_BITS+:PAYLOAD_BITS]),
          .m_word          (m_tower_data[t*WORD_W+:WORD_W])
      );
    end

    for (j = 0; j < JET_LANES; j = j + 1) begin : gen_jet_lane
      eb_frame_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .frame_start     (frame_start),
          .frame_start_next(frame_start_next),
          .frame_end_next  (frame_end_next),
          .framing         (framing_reg),
          .frame_valid     (frame_valid),
          .header_word_next(header_word_next),
          .s_payload       (jet_payload[j*PAYLOAD_BITS+:PAYLOAD_BITS]),
          .m_word          (m_jet_data[j*WORD_W+:WORD_W])
      );
    end

    for (o = 0; o < OBJECT_LANES; o = o + 1) begin : gen_object_lane
      eb_frame_lane u_lane (
          .clk             (clk),
          .rst_n           (rst_n),
          .frame_start     (frame_start),
          .frame_start_next(frame_start_next),
          .frame_end_next  (frame_end_next),
          .framing         (framing_reg),
          .frame_valid     (frame_valid),
          .header_word_next(header_word_next),
          .s_payload       (object_payload[o*PAYLOAD_BITS+:PAYLOAD_BITS]),
          .m_word          (m_object_data[o*WORD_W+:WORD_W])
      );
    end
  endgenerate

  assign m_lane_sof = sof_reg;

endmodule
