// Invariants IV-01 to IV-03, the same properties as the formal harnesses in formal/
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// one file holds the checkers of all three invariants
/* verilator lint_off DECLFILENAME */

// IV-01: two identifications of one channel are at least VETO+1 crossings apart
module eb_iv_decide_checker (
    input logic                  clk,
    input logic                  unit_rst_n,
    input logic                  ports_open,
    // only the phase, commit and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `EB_TAG_W-1:0] tag_76,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`EB_VETO_W-1:0] veto,
    input logic                  dec_id,
    input logic                  dec_mid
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

  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam logic [4:0] NEVER = 5'd16;

  logic tag_valid;
  logic [`EB_PHASE_W-1:0] tag_channel;
  logic commit_globals;

  assign tag_valid = tag_76[`EB_TAG_VALID];
  assign tag_channel = tag_76[`EB_TAG_PHASE];
  assign commit_globals = tag_valid && tag_76[`EB_TAG_COMMIT] && tag_channel == '0;

  // veto in force for the decision of each crossing
  logic [`EB_VETO_W-1:0] veto_active;
  logic [`EB_VETO_W-1:0] veto_in_force;

  assign veto_in_force = commit_globals ? veto : veto_active;

  always_ff @(posedge clk) begin
    if (!rst_n) veto_active <= `EB_VETO_DEFAULT;
    else if (commit_globals) veto_active <= veto;
  end

  // align with dec_* at offset 78
  logic [1:0] valid_delay;
  logic [`EB_PHASE_W-1:0] channel_delay[2];
  logic [`EB_VETO_W-1:0] veto_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
      channel_delay[0] <= '0;
      channel_delay[1] <= '0;
      veto_delay[0] <= '0;
      veto_delay[1] <= '0;
    end else begin
      valid_delay <= {valid_delay[0], tag_valid};
      channel_delay[0] <= tag_channel;
      channel_delay[1] <= channel_delay[0];
      veto_delay[0] <= veto_in_force;
      veto_delay[1] <= veto_delay[0];
    end
  end

  logic output_valid;
  logic [`EB_PHASE_W-1:0] output_channel;
  logic channel_in_range;

  assign output_valid = valid_delay[1];
  assign output_channel = channel_delay[1];
  assign channel_in_range = int'(output_channel) < CHANNELS;

  // crossings since the last identification of each channel, and its veto
  logic [4:0] since[CHANNELS];
  logic [`EB_VETO_W-1:0] window[CHANNELS];
  logic [4:0] channel_since;
  logic [`EB_VETO_W-1:0] channel_window;

  assign channel_since  = channel_in_range ? since[output_channel] : NEVER;
  assign channel_window = channel_in_range ? window[output_channel] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CHANNELS; i++) begin
        since[i]  <= NEVER;
        window[i] <= '0;
      end
    end else if (output_valid && channel_in_range) begin
      if (dec_id) begin
        since[output_channel]  <= '0;
        window[output_channel] <= veto_delay[1];
      end else if (channel_since != NEVER) begin
        since[output_channel] <= channel_since + 1'b1;
      end
    end
  end

  a_iv01_one_id_per_window :
  assert property (@(posedge clk) (output_valid && dec_id) |-> channel_since >= 5'(channel_window))
  else
    $error(
        "IV-01: channel %0d identified %0d crossings after its last id, veto %0d",
        output_channel,
        channel_since + 1,
        channel_window
    );

  a_iv01_no_id_when_masked :
  assert property (@(posedge clk) dec_id |-> !dec_mid)
  else $error("IV-01: id on a masked crossing of channel %0d", output_channel);

  a_iv01_no_id_before_valid :
  assert property (@(posedge clk) dec_id |-> output_valid)
  else $error("IV-01: id on a crossing from before reset");

  a_iv01_phase_range :
  assert property (@(posedge clk) output_valid |-> channel_in_range);

endmodule

// IV-02: every admitted accept leaves the accept queue as exactly one event, in
// accept order and with its own number; FIFO bounds and admission rules
module eb_iv_queue_checker #(
    parameter int QUEUE_DEPTH = 16,
    parameter int RUN_DEPTH   = 4
) (
    input logic                       clk,
    input logic                       unit_rst_n,
    input logic                       ports_open,
    input logic                       acc_valid_reg,
    input logic [    `EB_EVENT_W-1:0] acc_event_reg,
    input logic [`EB_ECR_COUNT_W-1:0] acc_ecr_reg,
    input logic                       admit_queue,
    input logic                       admit_extend,
    input logic                       admit_new_run,
    input logic                       admit_lost,
    input logic                       item_valid,
    input logic                       item_is_run,
    input logic                       queue_pop,
    input logic                       run_pop,
    input logic [    `EB_EVENT_W-1:0] head_event,
    input logic [`EB_ECR_COUNT_W-1:0] head_ecr,
    input logic [    `EB_EVENT_W-1:0] run_event,
    input logic [`EB_ECR_COUNT_W-1:0] run_ecr,
    input logic [`EB_RUN_COUNT_W-1:0] run_count,
    input logic [                7:0] queue_count,
    input logic [                7:0] run_fill,
    input logic [                7:0] order_count
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  typedef struct packed {
    logic [`EB_ECR_COUNT_W-1:0] ecr;
    logic [`EB_EVENT_W-1:0]     number;
  } accept_t;

  logic admitted;
  logic [`EB_RUN_COUNT_W-1:0] emitted;
  logic [`EB_EVENT_W-1:0] emitted_event;
  logic [`EB_ECR_COUNT_W-1:0] emitted_ecr;

  assign admitted = admit_queue || admit_extend || admit_new_run;
  assign emitted = queue_pop ? `EB_RUN_COUNT_W'(1) : (run_pop ? run_count : '0);
  assign emitted_event = queue_pop ? head_event : run_event;
  assign emitted_ecr = queue_pop ? head_ecr : run_ecr;

  // admitted accepts that have not left yet
  int in_flight;

  always_ff @(posedge clk) begin
    if (!rst_n) in_flight <= 0;
    else in_flight <= in_flight - int'(emitted) + int'(admitted);
  end

  // Every event leaving is compared with the oldest admitted accept. The
  // result is registered, so a mismatch is reported one cycle later.
  accept_t waiting[$];
  logic order_error;
  accept_t order_expected;
  accept_t order_seen;

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      order_error <= 1'b0;
    end else begin
      order_error <= 1'b0;
      for (int k = 0; k < int'(emitted); k++) begin
        if (waiting.size() == 0) break;
        if (waiting[0] != {emitted_ecr, emitted_event + `EB_EVENT_W'(k)}) begin
          order_error <= 1'b1;
          order_expected <= waiting[0];
          order_seen <= {emitted_ecr, emitted_event + `EB_EVENT_W'(k)};
        end
        void'(waiting.pop_front());
      end
      if (admitted) waiting.push_back({acc_ecr_reg, acc_event_reg});
    end
  end

  a_iv02_in_order :
  assert property (@(posedge clk) !order_error)
  else
    $error(
        "IV-02: event %0d/%0d left, accept %0d/%0d expected",
        order_seen.ecr,
        order_seen.number,
        order_expected.ecr,
        order_expected.number
    );

  a_iv02_no_phantom_or_duplicate :
  assert property (@(posedge clk) (queue_pop || run_pop) |-> int'(emitted) <= in_flight)
  else $error("IV-02: %0d events left with %0d accepts waiting", emitted, in_flight);

  a_iv02_none_left_behind :
  assert property (@(posedge clk) !item_valid |-> in_flight == 0)
  else $error("IV-02: queue empty with %0d accepts not sent", in_flight);

  a_iv02_run_not_empty :
  assert property (@(posedge clk) run_pop |-> run_count != '0);

  // the consumer takes the head item, of its own kind
  a_pop_head_kind :
  assert property (@(posedge clk)
      (queue_pop |-> (item_valid && !item_is_run)) and (run_pop |-> (item_valid && item_is_run)));

  // bounds
  a_queue_bound :
  assert property (@(posedge clk) int'(queue_count) <= QUEUE_DEPTH);

  a_run_bound :
  assert property (@(posedge clk) int'(run_fill) <= RUN_DEPTH);

  a_order_count :
  assert property (@(posedge clk) order_count == queue_count + run_fill);

  a_queue_no_overflow :
  assert property (@(posedge clk) admit_queue |-> int'(queue_count) < QUEUE_DEPTH);

  a_run_no_overflow :
  assert property (@(posedge clk) admit_new_run |-> int'(run_fill) < RUN_DEPTH);

  a_queue_no_underflow :
  assert property (@(posedge clk) (item_valid && !item_is_run) |-> queue_count != '0);

  a_run_no_underflow :
  assert property (@(posedge clk) (item_valid && item_is_run) |-> run_fill != '0);

  // admission by the rules of the specification
  a_one_outcome :
  assert property (@(posedge clk) $onehot0(
      {admit_queue, admit_extend, admit_new_run, admit_lost}
  ) && ((admitted || admit_lost) == acc_valid_reg));

  a_queued_when_room :
  assert property (@(posedge clk)
      admit_queue == (acc_valid_reg && int'(queue_count) < QUEUE_DEPTH && int'(run_fill) < RUN_DEPTH));

  a_lost_only_when_full :
  assert property (@(posedge clk) admit_lost |-> int'(run_fill) == RUN_DEPTH);

endmodule

// IV-03: the frame sent at a header carries the crossing in that header, and
// a valid gather never writes the bank being framed
module eb_iv_frame_checker #(
    parameter int NUM_SLICES = 16
) (
    input logic                                 clk,
    input logic                                 unit_rst_n,
    input logic                                 ports_open,
    input logic [              `EB_PHASE_W-1:0] phase_next,
    // tags are read in part
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                `EB_TAG_W-1:0] tag_79,
    input logic [                `EB_TAG_W-1:0] tag_105,
    input logic [    NUM_SLICES*`EB_LANE_W-1:0] result_word,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [      NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input logic [3*NUM_SLICES/4*`EB_LANE_W-1:0] m_tower_data,
    input logic                                 m_lane_sof
);

  // checks start once the reset has reached the unit
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int PHASES = `EB_PHASES;
  localparam int CHANNELS = NUM_SLICES * PHASES;
  localparam int ET_W = `EB_ET_W;
  localparam int WORD_W = `EB_LANE_W;
  localparam int TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam int TOWERS_PER_LANE = `EB_TOWERS_PER_LANE;
  localparam int PAYLOAD_BITS = `EB_PAYLOAD_BITS;
  localparam logic [`EB_PHASE_W-1:0] LAST_PHASE = `EB_PHASE_W'(PHASES - 1);

  // gather side
  logic [`EB_PHASE_W-1:0] gather_phase;
  logic [`EB_INDEX_W-1:0] gather_index;
  logic gather_bank;
  logic gather_good;

  assign gather_phase = tag_79[`EB_TAG_PHASE];
  assign gather_index = tag_79[`EB_TAG_INDEX];
  assign gather_bank  = gather_index[0];
  assign gather_good  = tag_79[`EB_TAG_VALID] && tag_79[`EB_TAG_SYNC];

  logic [2:0] lane_flags_in[TOWER_LANES];

  always_comb begin
    for (int lane = 0; lane < TOWER_LANES; lane++) lane_flags_in[lane] = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      automatic int lane = (slice * PHASES + int'(gather_phase)) / TOWERS_PER_LANE;
      if (int'(gather_phase) < PHASES && lane < TOWER_LANES) begin
        lane_flags_in[lane][2] |= result_word[slice*WORD_W+`EB_RESULT_MASK];
        lane_flags_in[lane][1] |= result_word[slice*WORD_W+`EB_RESULT_ID] &
            result_word[slice*WORD_W+`EB_RESULT_SATPULSE];
        lane_flags_in[lane][0] |= result_word[slice*WORD_W+`EB_RESULT_ID];
      end
    end
  end

  // what each bank holds, with the tag of the crossing it was gathered under
  logic written[2][CHANNELS];
  logic good[2][CHANNELS];
  logic [`EB_INDEX_W-1:0] index_of[2][CHANNELS];
  logic [`EB_CROSSING_W-1:0] crossing_of[2][CHANNELS];
  logic [ET_W-1:0] et[2][CHANNELS];
  logic [2:0] flags[2][TOWER_LANES];
  logic [`EB_INDEX_W-1:0] flags_index[2][TOWER_LANES];
  logic [PHASES-1:0] flags_phases[2][TOWER_LANES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int channel = 0; channel < CHANNELS; channel++) written[bank][channel] <= 1'b0;
        for (int lane = 0; lane < TOWER_LANES; lane++) flags_phases[bank][lane] <= '0;
      end
    end else if (int'(gather_phase) < PHASES) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        written[gather_bank][slice*PHASES+int'(gather_phase)] <= 1'b1;
        good[gather_bank][slice*PHASES+int'(gather_phase)] <= gather_good;
        index_of[gather_bank][slice*PHASES+int'(gather_phase)] <= gather_index;
        crossing_of[gather_bank][slice*PHASES+int'(gather_phase)] <= tag_79[`EB_TAG_CROSSING];
        et[gather_bank][slice*PHASES+int'(gather_phase)] <= tower_et[slice*ET_W+:ET_W];
      end
      for (int lane = 0; lane < TOWER_LANES; lane++) begin
        if (gather_phase == '0 || flags_index[gather_bank][lane] != gather_index) begin
          flags[gather_bank][lane] <= lane_flags_in[lane];
          flags_index[gather_bank][lane] <= gather_index;
          flags_phases[gather_bank][lane] <= PHASES'(1) << gather_phase;
        end else begin
          flags[gather_bank][lane] <= flags[gather_bank][lane] | lane_flags_in[lane];
          flags_phases[gather_bank][lane] <= flags_phases[gather_bank][lane] | (PHASES'(1) << gather_phase);
        end
      end
    end
  end

  // frame side
  logic header;
  logic frame_valid;
  logic frame_bank;
  logic [`EB_PHASE_W-1:0] word;
  logic [`EB_INDEX_W-1:0] frame_index;

  // The phase of the cycle is the one announced a cycle earlier. The first
  // cycle after reset is phase 0 but sends no header.
  logic after_reset;
  logic [`EB_PHASE_W-1:0] phase_announced;

  always_ff @(posedge clk) begin
    after_reset <= !unit_rst_n;
    phase_announced <= phase_next;
  end

  assign word = after_reset ? '0 : phase_announced;
  assign header = word == '0 && !after_reset;
  assign frame_valid = tag_105[`EB_TAG_VALID] && tag_105[`EB_TAG_SYNC];
  assign frame_index = tag_105[`EB_TAG_INDEX];
  assign frame_bank = frame_index[0];

  // the header's crossing in every slot of the bank, and in the header word
  logic bank_of_header_crossing;
  logic flags_of_header_crossing;
  logic header_crossing_of_data;
  logic [PAYLOAD_BITS-1:0] payload_next[TOWER_LANES];

  always_comb begin
    automatic logic [`EB_CROSSING_W-1:0] lane_crossing;
    bank_of_header_crossing  = 1'b1;
    flags_of_header_crossing = 1'b1;
    header_crossing_of_data  = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (!written[frame_bank][channel] || !good[frame_bank][channel] ||
          index_of[frame_bank][channel] != frame_index) begin
        bank_of_header_crossing = 1'b0;
      end
    end
    for (int lane = 0; lane < TOWER_LANES; lane++) begin
      lane_crossing = m_tower_data[lane*WORD_W+4+:`EB_CROSSING_W];
      if (flags_index[frame_bank][lane] != frame_index || !(&flags_phases[frame_bank][lane])) begin
        flags_of_header_crossing = 1'b0;
      end
      if (lane_crossing != crossing_of[frame_bank][lane*TOWERS_PER_LANE]) begin
        header_crossing_of_data = 1'b0;
      end
      payload_next[lane] = '0;
      if (frame_valid) begin
        for (int item = 0; item < TOWERS_PER_LANE; item++) begin
          payload_next[lane][PAYLOAD_BITS-(item+1)*ET_W+:ET_W] = et[frame_bank][lane*TOWERS_PER_LANE+item];
        end
        payload_next[lane][7:5] = flags[frame_bank][lane];
        payload_next[lane][4]   = tag_105[`EB_TAG_OVERSAMPLED];
      end
    end
  end

  a_iv03_bank_of_header_crossing :
  assert property (@(posedge clk) (header && frame_valid) |-> bank_of_header_crossing)
  else
    $error(
        "IV-03: bank %0d read for crossing index %0d holds other crossings", frame_bank, frame_index
    );

  a_iv03_flags_of_header_crossing :
  assert property (@(posedge clk) (header && frame_valid) |-> flags_of_header_crossing)
  else
    $error(
        "IV-03: lane flags of bank %0d are not those of crossing index %0d", frame_bank, frame_index
    );

  a_iv03_header_crossing_of_data :
  assert property (@(posedge clk) (header && frame_valid) |-> header_crossing_of_data)
  else
    $error("IV-03: header crossing differs from the crossing of the data in bank %0d", frame_bank);

  a_iv03_header_sof :
  assert property (@(posedge clk) m_lane_sof == header);

  // the payload words carry what the bank held at the header
  logic [PAYLOAD_BITS-1:0] payload[TOWER_LANES];
  logic sending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sending <= 1'b0;
    end else if (header) begin
      sending <= 1'b1;
      for (int lane = 0; lane < TOWER_LANES; lane++) payload[lane] <= payload_next[lane];
    end else if (word == LAST_PHASE) begin
      sending <= 1'b0;
    end
  end

  logic payload_ok;

  always_comb begin
    payload_ok = 1'b1;
    for (int lane = 0; lane < TOWER_LANES; lane++) begin
      if (int'(word) >= 1 && int'(word) <= `EB_PAYLOAD_WORDS &&
          m_tower_data[lane*WORD_W+:WORD_W] != payload[lane][PAYLOAD_BITS-WORD_W*int'(word)+:WORD_W]) begin
        payload_ok = 1'b0;
      end
    end
  end

  a_iv03_payload_of_header_crossing :
  assert property (@(posedge clk)
      (sending && word >= 4'd1 && int'(word) <= `EB_PAYLOAD_WORDS) |-> payload_ok)
  else $error("IV-03: payload word %0d differs from the bank read at its header", word);

  // exclusive ownership: a valid gather never writes the bank being framed
  a_iv03_bank_owned :
  assert property (@(posedge clk)
      (header && frame_valid && gather_good) |-> gather_bank != frame_bank)
  else $error("IV-03: bank %0d gathered while its frame is loaded", frame_bank);

endmodule

bind eb_decide eb_iv_decide_checker u_iv_decide_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .tag_76    (tag_76),
    .veto      (veto),
    .dec_id    (dec_id),
    .dec_mid   (dec_mid)
);

bind eb_accept_queue eb_iv_queue_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RUN_DEPTH  (RUN_DEPTH)
) u_iv_queue_checker (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .ports_open   (`EB_SVA_PORTS_OPEN),
    .acc_valid_reg(acc_valid_reg),
    .acc_event_reg(acc_event_reg),
    .acc_ecr_reg  (acc_ecr_reg),
    .admit_queue  (admit_queue),
    .admit_extend (admit_extend),
    .admit_new_run(admit_new_run),
    .admit_lost   (admit_lost),
    .item_valid   (item_valid),
    .item_is_run  (item_is_run),
    .queue_pop    (queue_pop),
    .run_pop      (run_pop),
    .head_event   (head_event),
    .head_ecr     (head_ecr),
    .run_event    (run_event),
    .run_ecr      (run_ecr),
    .run_count    (run_count),
    .queue_count  (8'(queue_count_reg)),
    .run_fill     (8'(run_fill_reg)),
    .order_count  (8'(order_count_reg))
);

bind eb_frame eb_iv_frame_checker #(
    .NUM_SLICES(NUM_SLICES)
) u_iv_frame_checker (
    .clk         (clk),
    .unit_rst_n  (rst_n),
    .ports_open  (`EB_SVA_PORTS_OPEN),
    .phase_next  (phase_next),
    .tag_79      (tag_79),
    .tag_105     (tag_105),
    .result_word (result_word),
    .tower_et    (tower_et),
    .m_tower_data(m_tower_data),
    .m_lane_sof  (m_lane_sof)
);
/* verilator lint_on DECLFILENAME */
