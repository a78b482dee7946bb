// Formal harness of eb_frame: frame content belongs to the crossing in its header
`include "eb_defs.vh"

module eb_frame_formal #(
    parameter int NUM_SLICES = 4
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     start,
    input logic                                                     bcr,
    input logic                                                     orbit_wrap,
    input logic                                                     empty,
    input logic                                                     commit,
    input logic                                                     test_pulse,
    input logic                                                     oversampled,
    input logic [                          NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input logic [                        NUM_SLICES*`EB_LANE_W-1:0] result_word,
    input logic [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    input logic [                                  `EB_TOTAL_W-1:0] crossing_total,
    input logic [             NUM_SLICES/4*`EB_OBJECT_COLUMN_W-1:0] object_column,
    input logic [                                              1:0] watch_slice,
    input logic [                                  `EB_PHASE_W-1:0] watch_phase
);

  localparam int PHASES = `EB_PHASES;
  localparam int ET_W = `EB_ET_W;
  localparam int WORD_W = `EB_LANE_W;
  localparam int TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam int JET_LANES = NUM_SLICES / 4;
  localparam int TOWERS_PER_LANE = `EB_TOWERS_PER_LANE;
  localparam int PAYLOAD_BITS = `EB_PAYLOAD_BITS;
  localparam int DELAY = `EB_OFF_FRAME_HEADER - `EB_OFF_RESULT_OUT;
  localparam logic [`EB_PHASE_W-1:0] LAST_PHASE = PHASES - 1;
  localparam logic [`EB_PHASE_W-1:0] LEAD_PHASES = `EB_OFF_RESULT_OUT % PHASES;

  // phase of tag_0 for each phase of tag_79
  typedef logic [`EB_PHASE_W-1:0] phase_table_t[16];

  function automatic phase_table_t lead_table();
    for (int phase = 0; phase < 16; phase++) begin
      lead_table[phase] = `EB_PHASE_W'((phase + `EB_OFF_RESULT_OUT) % PHASES);
    end
  endfunction

  localparam phase_table_t LEAD_OF = lead_table();

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // The frame reads three taps of the tag chain: tag_79 steers the gather,
  // tag_104 gives the next header and tag_105 names the frame, and it is paced
  // by the phase that tag_0 will show in the next cycle. We generate the tag
  // at offset 79 and delay it to get tag_104 and tag_105, which is what the
  // chain does between those taps. The phase of tag_0 runs from reset, and
  // once tag_79 is valid it leads the phase of tag_79 by 79 cycles (4 phases).
  // The one case this leaves out is a BCR that has reached tag_0 but not yet
  // tag_79: tag_0 then moves its phase up to 79 cycles later here than in the
  // chip, and every frame named in that time is not valid.
  logic [`EB_PHASE_W-1:0] free_phase_reg;
  logic gather_valid_reg;
  logic [`EB_PHASE_W-1:0] phase_reg;
  logic [`EB_CROSSING_W-1:0] crossing_reg;
  logic [`EB_INDEX_W-1:0] index_reg;
  logic sync_reg;
  logic empty_reg;
  logic commit_reg;
  logic test_pulse_reg;
  logic oversampled_reg;
  logic new_crossing;
  logic [`EB_TAG_W-1:0] tag_0;
  logic [`EB_TAG_W-1:0] tag_79;

  assign new_crossing = (bcr && !sync_reg) || phase_reg == LAST_PHASE;

  // next values of the phase counters, which also give the phase of tag_0 in
  // the next cycle
  logic [`EB_PHASE_W-1:0] free_phase_step;
  logic gather_valid_step;
  logic [`EB_PHASE_W-1:0] phase_step;
  logic [`EB_PHASE_W-1:0] phase_next;

  always_comb begin
    if (!rst_n) begin
      free_phase_step   = '0;
      gather_valid_step = 1'b0;
    end else begin
      free_phase_step   = (free_phase_reg == LAST_PHASE) ? '0 : free_phase_reg + 1'b1;
      gather_valid_step = gather_valid_reg || (start && free_phase_reg == LEAD_PHASES);
    end
    if (!rst_n || !gather_valid_reg) phase_step = '0;
    else phase_step = new_crossing ? '0 : phase_reg + 1'b1;
    phase_next = gather_valid_step ? LEAD_OF[phase_step] : free_phase_step;
  end

  always_ff @(posedge clk) begin
    free_phase_reg   <= free_phase_step;
    gather_valid_reg <= gather_valid_step;
    phase_reg        <= phase_step;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || !gather_valid_reg) begin
      crossing_reg   <= '0;
      index_reg      <= '0;
      sync_reg       <= 1'b0;
      empty_reg      <= 1'b0;
      commit_reg     <= 1'b0;
      test_pulse_reg <= 1'b0;
      oversampled_reg <= 1'b0;
    end else begin
      if (new_crossing) begin
        crossing_reg   <= (bcr || orbit_wrap) ? '0 : crossing_reg + 1'b1;
        index_reg      <= index_reg + 1'b1;
        empty_reg      <= empty;
        commit_reg     <= commit;
        test_pulse_reg <= test_pulse;
        oversampled_reg <= oversampled;
      end
      if (bcr) sync_reg <= 1'b1;
    end
  end

  always_comb begin
    tag_79 = '0;
    if (gather_valid_reg) begin
      tag_79[`EB_TAG_PHASE] = phase_reg;
      tag_79[`EB_TAG_CROSSING] = crossing_reg;
      tag_79[`EB_TAG_INDEX] = index_reg;
      tag_79[`EB_TAG_EMPTY] = empty_reg;
      tag_79[`EB_TAG_ORBIT_START] = crossing_reg == '0;
      tag_79[`EB_TAG_COMMIT] = commit_reg;
      tag_79[`EB_TAG_TEST_PULSE] = test_pulse_reg;
      tag_79[`EB_TAG_OVERSAMPLED] = oversampled_reg;
      tag_79[`EB_TAG_SYNC] = sync_reg;
      tag_79[`EB_TAG_VALID] = 1'b1;
    end
    tag_0 = '0;
    tag_0[`EB_TAG_PHASE] = gather_valid_reg ? LEAD_OF[phase_reg] : free_phase_reg;
  end

  // tag_79 to tag_105, tap k being tag_79 delayed by k cycles
  logic [DELAY*`EB_TAG_W-1:0] stage_reg;
  logic [(DELAY+1)*`EB_TAG_W-1:0] tag_taps;
  logic [`EB_TAG_W-1:0] tag_104;
  logic [`EB_TAG_W-1:0] tag_105;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_reg <= '0;
    else stage_reg <= {stage_reg[(DELAY-1)*`EB_TAG_W-1:0], tag_79};
  end

  assign tag_taps = {stage_reg, tag_79};
  assign tag_104  = tag_taps[(DELAY-1)*`EB_TAG_W+:`EB_TAG_W];
  assign tag_105  = tag_taps[DELAY*`EB_TAG_W+:`EB_TAG_W];

  wire [TOWER_LANES*WORD_W-1:0] m_tower_data;
  wire [  JET_LANES*WORD_W-1:0] m_jet_data;
  wire [  JET_LANES*WORD_W-1:0] m_object_data;
  wire                          m_lane_sof;

  eb_frame #(
      .NUM_SLICES(NUM_SLICES)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase_next    (phase_next),
      .tag_79        (tag_79),
      .tag_104       (tag_104),
      .tag_105       (tag_105),
      .tower_et      (tower_et),
      .result_word   (result_word),
      .jet_element   (jet_element),
      .crossing_total(crossing_total),
      .object_column (object_column),
      .m_tower_data  (m_tower_data),
      .m_jet_data    (m_jet_data),
      .m_object_data (m_object_data),
      .m_lane_sof    (m_lane_sof)
  );

  // The solver picks one channel to follow, fixed after the first cycle.
  logic [1:0] watch_slice_reg;
  logic [`EB_PHASE_W-1:0] watch_phase_reg;
  logic [6:0] watch_channel;
  logic [1:0] watch_lane;
  logic [4:0] watch_item;

  always_ff @(posedge clk) begin
    if (!started) begin
      watch_slice_reg <= watch_slice;
      watch_phase_reg <= watch_phase;
    end
  end

  always_comb begin
    if (started) assume (int'(watch_slice_reg) < NUM_SLICES && watch_phase_reg <= LAST_PHASE);
  end

  // lane and item of every channel, as constant tables to keep dividers
  // out of the model
  typedef logic [1:0] lane_table_t[NUM_SLICES*PHASES];
  typedef logic [4:0] item_table_t[NUM_SLICES*PHASES];

  function automatic lane_table_t lane_table();
    for (int channel = 0; channel < NUM_SLICES * PHASES; channel++) begin
      lane_table[channel] = 2'(channel / TOWERS_PER_LANE);
    end
  endfunction

  function automatic item_table_t item_table();
    for (int channel = 0; channel < NUM_SLICES * PHASES; channel++) begin
      item_table[channel] = 5'(channel % TOWERS_PER_LANE);
    end
  endfunction

  localparam lane_table_t LANE_OF = lane_table();
  localparam item_table_t ITEM_OF = item_table();

  assign watch_channel = 7'(watch_slice_reg) * 7'(PHASES) + 7'(watch_phase_reg);
  assign watch_lane = LANE_OF[watch_channel];
  assign watch_item = ITEM_OF[watch_channel];

  // Tower lanes carry only towers. With a jet-element channel nothing below
  // is checked, so the watched channel stays inside the tower lanes.
  always_comb begin
    if (started) assume (int'(watch_lane) < TOWER_LANES);
  end

  // flags of the watched lane's channels in the phase at the gather
  logic [`EB_PHASE_W-1:0] gather_phase;
  logic [`EB_INDEX_W-1:0] gather_index;
  logic gather_bank;
  logic gather_good;
  logic [2:0] lane_flags_in;

  assign gather_phase = tag_79[`EB_TAG_PHASE];
  assign gather_index = tag_79[`EB_TAG_INDEX];
  assign gather_bank  = gather_index[0];
  assign gather_good  = tag_79[`EB_TAG_VALID] && tag_79[`EB_TAG_SYNC];

  always_comb begin
    lane_flags_in = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (LANE_OF[7'(slice*PHASES)+7'(gather_phase)] == watch_lane) begin
        lane_flags_in[2] |= result_word[slice*WORD_W+`EB_RESULT_MASK];
        lane_flags_in[1] |= result_word[slice*WORD_W+`EB_RESULT_ID] &
            result_word[slice*WORD_W+`EB_RESULT_SATPULSE];
        lane_flags_in[0] |= result_word[slice*WORD_W+`EB_RESULT_ID];
      end
    end
  end

  // What each bank holds for the watched channel and lane, with the tag of
  // the crossing it was gathered under.
  logic written_reg[2];
  logic good_reg[2];
  logic [`EB_INDEX_W-1:0] index_of_reg[2];
  logic [`EB_CROSSING_W-1:0] crossing_of_reg[2];
  logic [ET_W-1:0] et_reg[2];
  logic [2:0] flags_reg[2];
  logic [`EB_INDEX_W-1:0] flags_index_reg[2];
  logic [PHASES-1:0] flags_phases_reg[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        written_reg[bank] <= 1'b0;
        flags_phases_reg[bank] <= '0;
      end
    end else begin
      if (gather_phase == watch_phase_reg) begin
        written_reg[gather_bank] <= 1'b1;
        good_reg[gather_bank] <= gather_good;
        index_of_reg[gather_bank] <= gather_index;
        crossing_of_reg[gather_bank] <= tag_79[`EB_TAG_CROSSING];
        et_reg[gather_bank] <= tower_et[watch_slice_reg*ET_W+:ET_W];
      end
      if (gather_phase == '0 || flags_index_reg[gather_bank] != gather_index) begin
        flags_reg[gather_bank] <= lane_flags_in;
        flags_index_reg[gather_bank] <= gather_index;
        flags_phases_reg[gather_bank] <= PHASES'(1) << gather_phase;
      end else begin
        flags_reg[gather_bank] <= flags_reg[gather_bank] | lane_flags_in;
        flags_phases_reg[gather_bank] <= flags_phases_reg[gather_bank] | (PHASES'(1) << gather_phase);
      end
    end
  end

  // frame side
  logic header;
  logic frame_valid;
  logic frame_bank;
  logic [`EB_PHASE_W-1:0] word;
  logic [WORD_W-1:0] lane_word;

  // The lanes load a cycle ahead, so the phase-0 cycle right after a reset
  // sends no header.
  logic running_reg = 1'b0;

  always_ff @(posedge clk) running_reg <= rst_n;

  assign word = tag_0[`EB_TAG_PHASE];
  assign header = word == '0 && running_reg;
  assign frame_valid = tag_105[`EB_TAG_VALID] && tag_105[`EB_TAG_SYNC];
  assign frame_bank = tag_105[`EB_TAG_INDEX] & 1'b1;

  always_comb begin
    lane_word = '0;
    for (int lane = 0; lane < TOWER_LANES; lane++) begin
      if (int'(watch_lane) == lane) lane_word = m_tower_data[lane*WORD_W+:WORD_W];
    end
  end

  // expectation for the payload words of the frame in flight
  logic checking_reg;
  logic checking_valid_reg;
  logic [ET_W-1:0] expected_et_reg;
  logic [2:0] expected_flags_reg;
  logic expected_mode_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      checking_reg <= 1'b0;
    end else if (header) begin
      checking_reg <= 1'b1;
      checking_valid_reg <= frame_valid;
      expected_et_reg <= et_reg[frame_bank];
      expected_flags_reg <= flags_reg[frame_bank];
      expected_mode_reg <= tag_105[`EB_TAG_OVERSAMPLED];
    end else if (word == LAST_PHASE) begin
      checking_reg <= 1'b0;
    end
  end

  // Bits of the watched tower in payload word k: payload bit b is bit b % 16
  // of word 13 - b / 16.
  logic [WORD_W-1:0] expected_mask;
  logic [WORD_W-1:0] expected_bits;

  always_comb begin
    automatic logic [7:0] payload_bit;
    expected_mask = '0;
    expected_bits = '0;
    for (int bit_index = 0; bit_index < ET_W; bit_index++) begin
      payload_bit = 8'(PAYLOAD_BITS - ET_W + bit_index) - 8'(watch_item) * 8'(ET_W);
      if (4'(`EB_PAYLOAD_WORDS) - 4'(payload_bit[7:4]) == word) begin
        expected_mask[payload_bit[3:0]] = 1'b1;
        expected_bits[payload_bit[3:0]] = checking_valid_reg && expected_et_reg[bit_index];
      end
    end
    if (int'(word) == `EB_PAYLOAD_WORDS) begin
      expected_mask[7:0] = 8'hFF;
      expected_bits[7:5] = checking_valid_reg ? expected_flags_reg : 3'b000;
      expected_bits[4] = checking_valid_reg && expected_mode_reg;
    end
  end

  // The objects task leaves the tower lanes to the prove task, which checks
  // them without the assumptions on the object columns, because their
  // induction alone takes minutes.
`ifndef EB_FORMAL_NO_TOWERS
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // IV-03: the bank read at a valid header holds the header's crossing
      a_bank_of_header_crossing :
      assert (!(header && frame_valid) || (written_reg[frame_bank] &&
          good_reg[frame_bank] && index_of_reg[frame_bank] == tag_105[`EB_TAG_INDEX]));
      a_header_crossing_of_data :
      assert (!(header && frame_valid) ||
          lane_word[`EB_HEADER_CROSSING] == crossing_of_reg[frame_bank]);
      a_flags_of_header_crossing :
      assert (!(header && frame_valid) ||
          (flags_index_reg[frame_bank] == tag_105[`EB_TAG_INDEX] && &flags_phases_reg[frame_bank]));
      a_header_sof :
      assert (m_lane_sof == header && (!header || lane_word[`EB_HEADER_NOT_VALID] == !frame_valid));

      // the payload words carry what the bank held at the header
      a_payload_of_header_crossing :
      assert (!(checking_reg && !header && word != LAST_PHASE) ||
          (lane_word & expected_mask) == expected_bits);

      // exclusive ownership: a valid gather never writes the bank being framed
      a_bank_owned : assert (!(header && frame_valid && gather_good) || gather_bank != frame_bank);
    end
  end
`endif

`ifdef EB_FORMAL_OBJECTS
  // Object lanes. eb_cluster holds the objects of crossing n from T0(n) + 101
  // to T0(n) + 115, the cycles in which tag_101 shows crossing n, and its
  // columns are well formed: a count of 0 to 8 and zero slots from the count
  // on. We record the column when tag_101 opens a crossing, and the frame of
  // that crossing must carry it.
  localparam int COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam int SLOT_W = `EB_OBJECT_W;
  localparam int SLOTS = `EB_OBJECT_SLOTS;
  localparam int OBJECT_TAP = `EB_OFF_CLUSTER_IN + `EB_CLUSTER_STAGES - `EB_OFF_RESULT_OUT;

  logic [`EB_TAG_W-1:0] tag_101;
  logic [`EB_TAG_W-1:0] tag_102;
  logic [JET_LANES*COLUMN_W-1:0] object_last_reg;
  logic [JET_LANES*COLUMN_W-1:0] object_record_reg;
  logic [`EB_INDEX_W-1:0] object_record_index_reg;
  logic object_record_valid_reg;

  assign tag_101 = tag_taps[OBJECT_TAP*`EB_TAG_W+:`EB_TAG_W];
  assign tag_102 = tag_taps[(OBJECT_TAP+1)*`EB_TAG_W+:`EB_TAG_W];

  function automatic logic column_legal(logic [COLUMN_W-1:0] column);
    logic [3:0] count;
    count = column[`EB_OBJECT_COUNT];
    if (count > 4'(SLOTS)) return 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i >= int'(count) && column[(SLOTS-1-i)*SLOT_W+:SLOT_W] != '0) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic column_saturated(logic [COLUMN_W-1:0] column);
    logic saturated;
    saturated = 1'b0;
    for (int i = 0; i < SLOTS; i++) begin
      if (i < int'(column[`EB_OBJECT_COUNT]))
        saturated |= column[(SLOTS-1-i)*SLOT_W+`EB_OBJECT_SAT];
    end
    return saturated;
  endfunction

  always_ff @(posedge clk) begin
    object_last_reg <= object_column;
    if (!rst_n) begin
      object_record_valid_reg <= 1'b0;
    end else if (tag_101[`EB_TAG_VALID] && tag_101[`EB_TAG_PHASE] == '0) begin
      object_record_valid_reg <= 1'b1;
      object_record_reg <= object_column;
      object_record_index_reg <= tag_101[`EB_TAG_INDEX];
    end
  end

  logic [JET_LANES-1:0] object_columns_legal;

  always_comb begin
    for (int lane = 0; lane < JET_LANES; lane++) begin
      object_columns_legal[lane] = column_legal(object_column[lane*COLUMN_W+:COLUMN_W]);
    end
  end

  always_comb begin
    if (started) begin
      assume (&object_columns_legal);
      if (tag_101[`EB_TAG_VALID] && tag_101[`EB_TAG_PHASE] != '0)
        assume (object_column == object_last_reg);
    end
  end

  // the payload of every object lane, latched at the header; bit 3 is the
  // jet lane's bit 3 and is checked against that lane
  logic object_checking_reg;
  logic [JET_LANES*PAYLOAD_BITS-1:0] object_expected_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      object_checking_reg <= 1'b0;
    end else if (header) begin
      object_checking_reg <= 1'b1;
      for (int lane = 0; lane < JET_LANES; lane++) begin
        automatic logic [COLUMN_W-1:0] column = object_record_reg[lane*COLUMN_W+:COLUMN_W];
        object_expected_reg[lane*PAYLOAD_BITS+:PAYLOAD_BITS] <= frame_valid ?
            {column, 32'b0, 1'b0, column_saturated(column), tag_105[`EB_TAG_OVERSAMPLED], 1'b0} :
            '0;
      end
    end else if (word == LAST_PHASE) begin
      object_checking_reg <= 1'b0;
    end
  end

  logic [JET_LANES*WORD_W-1:0] object_expected_word;
  logic [JET_LANES*WORD_W-1:0] object_word_mask;

  always_comb begin
    for (int lane = 0; lane < JET_LANES; lane++) begin
      object_expected_word[lane*WORD_W+:WORD_W] =
          WORD_W'(object_expected_reg[lane*PAYLOAD_BITS+:PAYLOAD_BITS] >>
          (WORD_W * (`EB_PAYLOAD_WORDS - int'(word))));
      object_word_mask[lane*WORD_W+:WORD_W] = (int'(word) == `EB_PAYLOAD_WORDS) ? 16'hFFF7 : 16'hFFFF;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // the column framed at a valid header is the one recorded for its crossing
      a_object_record_of_header :
      assert (!(header && frame_valid) || (object_record_valid_reg &&
          object_record_index_reg == tag_105[`EB_TAG_INDEX]));
      // same header on the object lanes as on the tower lanes
      a_object_header : assert (!header || m_object_data == {JET_LANES{m_tower_data[WORD_W-1:0]}});
      // payload words 1 to 13 from the column of the header's crossing
      a_object_payload :
      assert (!(object_checking_reg && !header && word != LAST_PHASE) ||
          (m_object_data & object_word_mask) == object_expected_word);
      // induction helpers: the record stays the held column of its crossing,
      // and a frame that is not valid is expected to carry zeros
      h_object_checking :
      assert (object_checking_reg == checking_reg &&
          (!object_checking_reg || checking_valid_reg || object_expected_reg == '0));
      h_object_record :
      assert (!(object_record_valid_reg && tag_101[`EB_TAG_VALID] &&
          tag_101[`EB_TAG_INDEX] == object_record_index_reg) || object_record_reg == object_column);
      // bit 3 of word 13 as bit 3 of the jet lane
      a_object_mid :
      assert (!(object_checking_reg && int'(word) == `EB_PAYLOAD_WORDS) ||
          (m_object_data & {JET_LANES{16'h0008}}) == (m_jet_data & {JET_LANES{16'h0008}}));
    end
  end

  // Induction helpers on the lanes' own registers. From payload word 1 to 13
  // the word register and the shift register of each object lane hold the
  // payload latched at the header, less the words already sent, and its bit 3
  // travels with the same bit of the jet lane, which is all zero in a frame
  // that is not valid. The record belongs to the crossing that tag_101
  // showed in the cycle before, which tag_102 shows now.
  logic [7:0] object_shift;
  logic [PAYLOAD_BITS-1:0] object_mid_mask;
  logic [JET_LANES-1:0] object_lane_ok;
  logic [JET_LANES-1:0] object_zeros_ok;

  assign object_shift = (word == '0) ? 8'd0 : 8'(WORD_W) * 8'(word - 1'b1);
  assign object_mid_mask = PAYLOAD_BITS'(8) << object_shift;

  for (genvar lane = 0; lane < JET_LANES; lane++) begin : gen_object_lane_ok
    wire [PAYLOAD_BITS-1:0] object_design = {
      u_frame.gen_object_lane[lane].u_lane.word_reg, u_frame.gen_object_lane[lane].u_lane.payload_reg
    };
    wire [PAYLOAD_BITS-1:0] jet_design = {
      u_frame.gen_jet_lane[lane].u_lane.word_reg, u_frame.gen_jet_lane[lane].u_lane.payload_reg
    };
    wire [PAYLOAD_BITS-1:0] expected = object_expected_reg[lane*PAYLOAD_BITS+:PAYLOAD_BITS] << object_shift;

    // bits 35:3 and 0 of the latched payload
    assign object_zeros_ok[lane] =
        (object_expected_reg[lane*PAYLOAD_BITS+:PAYLOAD_BITS] & PAYLOAD_BITS'(36'hF_FFFF_FFF9)) == '0;
    assign object_lane_ok[lane] = ((object_design ^ expected) & ~object_mid_mask) == '0 &&
        ((object_design ^ jet_design) & object_mid_mask) == '0 &&
        (checking_valid_reg || jet_design == '0);
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_object_sof : assert (m_lane_sof == header && (running_reg || !object_checking_reg));
      h_object_lanes :
      assert (!object_checking_reg ||
          (&object_zeros_ok && (header || word == LAST_PHASE || &object_lane_ok)));
      h_object_record_index :
      assert (object_record_valid_reg == tag_102[`EB_TAG_VALID] &&
          (!object_record_valid_reg || object_record_index_reg == tag_102[`EB_TAG_INDEX]));
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_object_payload :
      cover (object_checking_reg && int'(word) == 2 && object_expected_reg[PAYLOAD_BITS-1-:4] != '0);
    end
  end
`endif

  // Induction helper: neighbouring taps of the chain are one legal step of
  // the tag apart, so an induction trace starts from a possible history.
  function automatic logic tag_step(logic [`EB_TAG_W-1:0] older, logic [`EB_TAG_W-1:0] newer);
    logic [`EB_TAG_W-1:0] first;
    logic same_crossing;
    logic next_crossing;

    first = '0;
    first[`EB_TAG_VALID] = 1'b1;
    first[`EB_TAG_ORBIT_START] = 1'b1;
    if (!older[`EB_TAG_VALID]) return older == '0 && (newer == '0 || newer == first);
    if (!newer[`EB_TAG_VALID] || older[`EB_TAG_PHASE] > LAST_PHASE) return 1'b0;

    same_crossing = older[`EB_TAG_PHASE] != LAST_PHASE &&
        newer[`EB_TAG_PHASE] == older[`EB_TAG_PHASE] + 1'b1 &&
        newer[`EB_TAG_W-1:`EB_PHASE_W] == older[`EB_TAG_W-1:`EB_PHASE_W];
    next_crossing = newer[`EB_TAG_PHASE] == '0 &&
        newer[`EB_TAG_INDEX] == older[`EB_TAG_INDEX] + 1'b1 &&
        (newer[`EB_TAG_CROSSING] == '0 || newer[`EB_TAG_CROSSING] == older[`EB_TAG_CROSSING] + 1'b1) &&
        newer[`EB_TAG_ORBIT_START] == (newer[`EB_TAG_CROSSING] == '0) &&
        (older[`EB_TAG_PHASE] == LAST_PHASE || (!older[`EB_TAG_SYNC] && newer[`EB_TAG_SYNC])) &&
        (newer[`EB_TAG_SYNC] == older[`EB_TAG_SYNC] ||
         (!older[`EB_TAG_SYNC] && newer[`EB_TAG_SYNC] && newer[`EB_TAG_CROSSING] == '0));
    return same_crossing || next_crossing;
  endfunction

  logic [DELAY-1:0] chain_legal;

  always_comb begin
    for (int stage = 0; stage < DELAY; stage++) begin
      chain_legal[stage] =
          tag_step(tag_taps[(stage+1)*`EB_TAG_W+:`EB_TAG_W], tag_taps[stage*`EB_TAG_W+:`EB_TAG_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_chain_legal :
      assert (&chain_legal && phase_reg <= LAST_PHASE && free_phase_reg <= LAST_PHASE &&
          (gather_valid_reg || tag_79 == '0));
    end
  end

  // Induction helpers: what the shadow holds for each bank matches the
  // newest tag past the gather point and the design's bank, and the lane
  // being shifted out holds the expectation latched at its header.
  localparam int FIRST_GATHERED = 1;

  logic [1:0] match_found;
  logic [`EB_TAG_W-1:0] match_tag[2];
  logic [1:0] newest_found;
  logic [`EB_INDEX_W-1:0] newest_index[2];
  logic [PHASES-1:0] phases_seen[2];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      match_found[bank] = 1'b0;
      match_tag[bank] = '0;
      newest_found[bank] = 1'b0;
      newest_index[bank] = '0;
      phases_seen[bank] = '0;
    end
    for (int stage = FIRST_GATHERED; stage <= DELAY; stage++) begin
      automatic logic [`EB_TAG_W-1:0] tag = tag_taps[stage*`EB_TAG_W+:`EB_TAG_W];
      automatic logic [`EB_INDEX_W-1:0] index = tag[`EB_TAG_INDEX];
      automatic int bank = int'(index[0]);
      if (!tag[`EB_TAG_VALID]) continue;
      if (!match_found[bank] && tag[`EB_TAG_PHASE] == watch_phase_reg) begin
        match_found[bank] = 1'b1;
        match_tag[bank]   = tag;
      end
      if (!newest_found[bank]) begin
        newest_found[bank] = 1'b1;
        newest_index[bank] = index;
      end
      if (index == newest_index[bank]) phases_seen[bank] |= PHASES'(1) << tag[`EB_TAG_PHASE];
    end
  end

  // design state of the watched lane and channel
  logic [TOWER_LANES*3-1:0] design_flags[2];
  logic [2:0] design_lane_flags[2];
  logic [ET_W-1:0] design_et[2];
  logic [PAYLOAD_BITS-1:0] design_payload;
  logic design_framing;

  assign design_flags[0] = u_frame.tower_flag_reg[0];
  assign design_flags[1] = u_frame.tower_flag_reg[1];

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      design_lane_flags[bank] = design_flags[bank][watch_lane*3+:3];
    end
    design_et[0] = u_frame.tower_bank0_reg[watch_channel*ET_W+:ET_W];
    design_et[1] = u_frame.tower_bank1_reg[watch_channel*ET_W+:ET_W];
    // the word leaving now, then the rest of the payload
    case (watch_lane)
      2'd0:
      design_payload = {
        u_frame.gen_tower_lane[0].u_lane.word_reg, u_frame.gen_tower_lane[0].u_lane.payload_reg
      };
      2'd1:
      design_payload = {
        u_frame.gen_tower_lane[1].u_lane.word_reg, u_frame.gen_tower_lane[1].u_lane.payload_reg
      };
      default:
      design_payload = {
        u_frame.gen_tower_lane[2].u_lane.word_reg, u_frame.gen_tower_lane[2].u_lane.payload_reg
      };
    endcase
  end

  assign design_framing = u_frame.framing_reg;

  // the latched expectation, placed in the payload and shifted by the words sent
  logic [PAYLOAD_BITS-1:0] latched_mask;
  logic [PAYLOAD_BITS-1:0] latched_bits;
  logic [PAYLOAD_BITS-1:0] shifted_mask;
  logic [PAYLOAD_BITS-1:0] shifted_bits;

  always_comb begin
    automatic logic [7:0] payload_bit;
    latched_mask = '0;
    latched_bits = '0;
    for (int bit_index = 0; bit_index < ET_W; bit_index++) begin
      payload_bit = 8'(PAYLOAD_BITS - ET_W + bit_index) - 8'(watch_item) * 8'(ET_W);
      latched_mask[payload_bit] = 1'b1;
      latched_bits[payload_bit] = checking_valid_reg && expected_et_reg[bit_index];
    end
    latched_mask[7:0] = 8'hFF;
    latched_bits[7:5] = checking_valid_reg ? expected_flags_reg : 3'b000;
    latched_bits[4] = checking_valid_reg && expected_mode_reg;
    shifted_mask = latched_mask << (WORD_W * (int'(word) - 1));
    shifted_bits = latched_bits << (WORD_W * (int'(word) - 1));
  end

  logic [1:0] bank_ok;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_ok[bank] = (!written_reg[bank] || design_et[bank] == et_reg[bank]) &&
          (!match_found[bank] || (written_reg[bank] &&
          good_reg[bank] == (match_tag[bank][`EB_TAG_VALID] && match_tag[bank][`EB_TAG_SYNC]) &&
          index_of_reg[bank] == match_tag[bank][`EB_TAG_INDEX] &&
          crossing_of_reg[bank] == match_tag[bank][`EB_TAG_CROSSING])) &&
          (flags_phases_reg[bank] == '0 || design_lane_flags[bank] == flags_reg[bank]) &&
          (!newest_found[bank] || (flags_index_reg[bank] == newest_index[bank] &&
          (flags_phases_reg[bank] & phases_seen[bank]) == phases_seen[bank]));
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_checking : assert (!checking_reg || !checking_valid_reg || (gather_valid_reg && sync_reg));
      h_generator :
      assert (gather_valid_reg || (phase_reg == '0 && crossing_reg == '0 && index_reg == '0 &&
          !sync_reg && !empty_reg && !commit_reg && !test_pulse_reg && !oversampled_reg));
      h_framing : assert (!(m_lane_sof || checking_reg) || design_framing);
`ifndef EB_FORMAL_NO_TOWERS
      h_banks : assert (&bank_ok);
      h_lane_payload :
      assert (!checking_reg || word == '0 || word == LAST_PHASE ||
          (checking_valid_reg ? ((design_payload ^ shifted_bits) & shifted_mask) == '0 :
          design_payload == '0));
`endif
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_second_use_of_bank :
      cover (header && frame_valid && tag_105[`EB_TAG_INDEX] >= 12'd3 && et_reg[frame_bank] != '0);
      c_payload_checked :
      cover (checking_reg && checking_valid_reg && word == 4'd13 && expected_flags_reg != '0);
      c_mode_flag_checked :
      cover (checking_reg && checking_valid_reg && word == 4'd13 && expected_mode_reg);
    end
  end

endmodule
