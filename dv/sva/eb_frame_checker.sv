// Assertions on eb_frame: frame content belongs to the crossing in its header

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// the tags are read in part
/* verilator lint_off UNUSEDSIGNAL */
module eb_frame_checker #(
    parameter int NUM_SLICES = 16
) (
    input logic                                                     clk,
    input logic                                                     unit_rst_n,
    input logic                                                     ports_open,
    input logic [                                    `EB_TAG_W-1:0] tag_79,
    input logic [                                    `EB_TAG_W-1:0] tag_105,
    input logic [                          NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input logic [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    input logic [                                  `EB_TOTAL_W-1:0] crossing_total,
    input logic [                    3*NUM_SLICES/4*`EB_LANE_W-1:0] m_tower_data,
    input logic [                      NUM_SLICES/4*`EB_LANE_W-1:0] m_jet_data,
    input logic [                      NUM_SLICES/4*`EB_LANE_W-1:0] m_object_data,
    input logic                                                     m_lane_sof,
    input logic                                                     gather_bank,
    input logic                                                     frame_start,
    input logic                                                     frame_bank,
    input logic                                                     frame_valid,
    input logic [   NUM_SLICES*`EB_CHANNELS_PER_SLICE*`EB_ET_W-1:0] frame_towers
);

  // Checks start once the reset has reached the unit. In the chip the ports
  // stay closed until rst_n has passed the tree, whatever the start state,
  // and a unit testbench resets the unit from its first cycle.
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // A disable condition is read with current values, and the reset register
  // has already taken its next value when a property is evaluated, so the
  // sampled value is used. The formatter would break the line apart.
  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int ET_W = `EB_ET_W;
  localparam int JET_W = `EB_JET_W;
  localparam int PHASES = `EB_PHASES;
  localparam int CHANNELS = NUM_SLICES * PHASES;
  localparam int NUM_JETS = CHANNELS / 4;
  localparam int HISTORY = 4;

  // The checker follows every bank write of the design and keeps the index
  // of the crossing that each slot holds. At a valid header the bank being
  // framed must hold the header's crossing in every slot. Separately, every
  // tower ET that arrives is kept four crossings deep by index, so the bank
  // content and the sums from eb_sum can be compared with that crossing.
  logic [`EB_INDEX_W-1:0] bank_index[2][CHANNELS];
  logic bank_written[2][CHANNELS];
  logic [ET_W-1:0] seen_et[HISTORY][CHANNELS];

  wire [`EB_INDEX_W-1:0] gather_index = tag_79[`EB_TAG_INDEX];
  wire [`EB_PHASE_W-1:0] gather_phase = tag_79[`EB_TAG_PHASE];
  wire [`EB_INDEX_W-1:0] frame_index = tag_105[`EB_TAG_INDEX];
  wire [1:0] gather_slot = gather_index[1:0];
  wire [1:0] frame_slot = frame_index[1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int channel = 0; channel < CHANNELS; channel++) begin
          bank_written[bank][channel] <= 1'b0;
        end
      end
    end else if (tag_79[`EB_TAG_VALID]) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        bank_index[gather_bank][slice*PHASES+int'(gather_phase)] <= gather_index;
        bank_written[gather_bank][slice*PHASES+int'(gather_phase)] <= 1'b1;
        seen_et[gather_slot][slice*PHASES+int'(gather_phase)] <= tower_et[slice*ET_W+:ET_W];
      end
    end
  end

  // bank and sums of the header's crossing
  logic bank_crossing_ok;
  logic bank_content_ok;
  logic sums_ok;
  int   expected_total;
  logic expected_total_full;

  always_comb begin
    bank_crossing_ok = 1'b1;
    bank_content_ok = 1'b1;
    sums_ok = 1'b1;
    expected_total = 0;
    expected_total_full = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!bank_written[frame_bank][channel] || bank_index[frame_bank][channel] != frame_index) begin
        bank_crossing_ok = 1'b0;
      end
      if (frame_towers[channel*ET_W+:ET_W] != seen_et[frame_slot][channel]) begin
        bank_content_ok = 1'b0;
      end
    end
    for (int jet = 0; jet < NUM_JETS; jet++) begin
      automatic int   sum = 0;
      automatic logic full = 1'b0;
      for (int member = 0; member < 4; member++) begin
        automatic int channel = 4 * jet + member;
        // odd slices are left out of the sums of an oversampled crossing
        if (tag_105[`EB_TAG_OVERSAMPLED] && (channel / PHASES) % 2 == 1) continue;
        sum += int'(seen_et[frame_slot][channel]);
        full |= (seen_et[frame_slot][channel] == `EB_ET_MAX);
      end
      if (full) sum = int'(`EB_JET_MAX);
      expected_total += sum;
      expected_total_full |= full;
      if (jet_element[jet*JET_W+:JET_W] != JET_W'(sum)) sums_ok = 1'b0;
    end
    if (expected_total_full) expected_total = int'(`EB_TOTAL_MAX);
    if (crossing_total != `EB_TOTAL_W'(expected_total)) sums_ok = 1'b0;
  end

  a_bank_holds_header_crossing :
  assert property (@(posedge clk) (frame_start && frame_valid) |-> bank_crossing_ok)
  else $error("eb_frame: bank read for crossing index %0d holds other crossings", frame_index);

  a_bank_content :
  assert property (@(posedge clk) (frame_start && frame_valid) |-> bank_content_ok)
  else
    $error("eb_frame: bank of crossing index %0d differs from the ETs that arrived", frame_index);

  a_sums_of_header_crossing :
  assert property (@(posedge clk) (frame_start && frame_valid) |-> sums_ok)
  else $error("eb_frame: jet elements or total are not those of crossing index %0d", frame_index);

  // fixed latency: a valid frame starts at offset 105 of its crossing
  a_valid_header_at_phase_0 :
  assert property (@(posedge clk) (frame_start && frame_valid) |-> (tag_105[`EB_TAG_PHASE] == 0));

  // every lane carries the same header
  wire [`EB_LANE_W-1:0] header_0 = m_tower_data[`EB_LANE_W-1:0];
  logic lanes_same;

  always_comb begin
    lanes_same = 1'b1;
    for (int lane = 0; lane < 3 * NUM_SLICES / 4; lane++) begin
      if (m_tower_data[lane*`EB_LANE_W+:`EB_LANE_W] != header_0) lanes_same = 1'b0;
    end
    for (int lane = 0; lane < NUM_SLICES / 4; lane++) begin
      if (m_jet_data[lane*`EB_LANE_W+:`EB_LANE_W] != header_0) lanes_same = 1'b0;
      if (m_object_data[lane*`EB_LANE_W+:`EB_LANE_W] != header_0) lanes_same = 1'b0;
    end
  end

  a_same_header_on_every_lane :
  assert property (@(posedge clk) m_lane_sof |-> lanes_same);

  a_header_crossing :
  assert property (@(posedge clk)
      m_lane_sof |-> (header_0[`EB_HEADER_CROSSING] == tag_105[`EB_TAG_CROSSING] &&
                      header_0[`EB_HEADER_NOT_VALID] == !frame_valid));

  // lanes are zero from the cycle after a reset until the first header
  logic quiet;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) quiet <= 1'b1;
    else if (m_lane_sof) quiet <= 1'b0;
  end

  a_zero_after_reset :
  assert property (@(posedge clk) disable iff (1'b0)
      !unit_rst_n |=> (m_tower_data == '0 && m_jet_data == '0 && m_object_data == '0 && !m_lane_sof));

  a_zero_until_header :
  assert property (@(posedge clk)
      (quiet && !m_lane_sof) |-> (m_tower_data == '0 && m_jet_data == '0 && m_object_data == '0));

  // Once synchronized the phase never moves, so headers are 15 cycles apart,
  // and a frame that is not valid carries a zero payload. The tag of the
  // frame is synchronized only well after the BCR that fixed the phase.
  int   word_count;
  logic frame_invalid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_count <= 0;
      frame_invalid <= 1'b0;
    end else if (m_lane_sof) begin
      word_count <= 1;
      frame_invalid <= !frame_valid;
    end else if (word_count != 0) begin
      word_count <= word_count + 1;
    end
  end

  a_header_period :
  assert property (@(posedge clk) (tag_105[`EB_TAG_SYNC] && $past(
      tag_105[`EB_TAG_SYNC]
  ) && word_count != 0) |-> (m_lane_sof == (word_count == PHASES)));

  a_invalid_payload_zero :
  assert property (@(posedge clk)
      (frame_invalid && !m_lane_sof && word_count >= 1 && word_count <= `EB_PAYLOAD_WORDS) |->
      (m_tower_data == '0 && m_jet_data == '0 && m_object_data == '0));

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind eb_frame eb_frame_checker #(
    .NUM_SLICES(NUM_SLICES)
) u_frame_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .tag_79        (tag_79),
    .tag_105       (tag_105),
    .tower_et      (tower_et),
    .jet_element   (jet_element),
    .crossing_total(crossing_total),
    .m_tower_data  (m_tower_data),
    .m_jet_data    (m_jet_data),
    .m_object_data (m_object_data),
    .m_lane_sof    (m_lane_sof),
    .gather_bank   (gather_bank),
    .frame_start   (frame_start),
    .frame_bank    (frame_bank),
    .frame_valid   (frame_valid),
    .frame_towers  (frame_towers)
);
