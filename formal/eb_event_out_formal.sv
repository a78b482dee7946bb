// Formal harness of eb_event_out: each descriptor leaves as its events, in order, on the stream port
`include "eb_defs.vh"

module eb_event_out_formal #(
    parameter int NUM_SLICES      = 2,
    parameter int SLICES_PER_WORD = 2,
    parameter int DERAND_ADDR_W   = 7
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           desc_push,
    input logic                           desc_overflow,
    input logic                           desc_data_lost,
    input logic [        `EB_EVENT_W-1:0] desc_event,
    input logic [    `EB_ECR_COUNT_W-1:0] desc_ecr,
    input logic [     `EB_CROSSING_W-1:0] desc_crossing,
    input logic [        `EB_INDEX_W-1:0] desc_central,
    input logic [          `EB_SET_W-1:0] desc_set,
    input logic                           desc_mode,
    input logic                           desc_test_pulse,
    input logic [       `EB_WINDOW_W-1:0] desc_window,
    input logic [       `EB_WINDOW_W-1:0] desc_pre,
    input logic [   `EB_RO_LATENCY_W-1:0] desc_latency,
    input logic                           desc_zs,
    input logic                           desc_accept_lost,
    input logic [    `EB_RUN_COUNT_W-1:0] desc_count,
    input logic [      DERAND_ADDR_W-1:0] desc_base,
    input logic                           rd_grant,
    input logic [SLICES_PER_WORD*256-1:0] rd_data,
    input logic                           m_axis_tready,
    input logic                           pick,
    input logic [    `EB_RUN_COUNT_W-1:0] pick_offset
);

  localparam int EVENT_W = `EB_EVENT_W;
  localparam int ECR_W = `EB_ECR_COUNT_W;
  localparam int COUNT_W = `EB_RUN_COUNT_W;
  localparam int TALLY_W = COUNT_W + 2;
  localparam int DESC_DEPTH = 16;
  localparam int DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam int PACK_DEPTH = 4;

  localparam logic [2:0] O_IDLE = 3'd0;
  localparam logic [2:0] O_HEAD0 = 3'd1;
  localparam logic [2:0] O_HEAD1 = 3'd2;
  localparam logic [2:0] O_BODY = 3'd3;
  localparam logic [2:0] O_TRAIL = 3'd4;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  logic                     desc_space;
  logic                     rd_req;
  logic [DERAND_ADDR_W-1:0] rd_addr;
  logic                     release_valid;
  logic [              3:0] release_words;
  logic [   `EB_AXIS_W-1:0] m_axis_tdata;
  logic                     m_axis_tvalid;
  logic                     m_axis_tlast;
  logic                     event_sent;
  logic                     data_lost;

  // What the copy engine guarantees of its pushes, proved in
  // eb_readout_front_formal. We assume it of the pushes before the current
  // cycle only, so that the two proofs do not lean on each other in the
  // same cycle. The derandomizer grants only requested reads.
  logic                     push_fit_reg;

  always_ff @(posedge clk) begin
    push_fit_reg <= !rst_n || !desc_push || (desc_space && desc_count != '0 && (desc_overflow || desc_count == COUNT_W'(1)) &&
        !(desc_overflow && desc_data_lost) && (!desc_overflow || desc_crossing == '0));
  end

  always_comb begin
    if (started) assume (push_fit_reg);
    assume (!rd_grant || rd_req);
  end

  eb_event_out #(
      .NUM_SLICES     (NUM_SLICES),
      .SLICES_PER_WORD(SLICES_PER_WORD),
      .DERAND_ADDR_W  (DERAND_ADDR_W),
      .DESC_DEPTH     (DESC_DEPTH)
  ) u_event_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_push       (desc_push),
      .desc_overflow   (desc_overflow),
      .desc_data_lost  (desc_data_lost),
      .desc_event      (desc_event),
      .desc_ecr        (desc_ecr),
      .desc_crossing   (desc_crossing),
      .desc_central    (desc_central),
      .desc_set        (desc_set),
      .desc_mode       (desc_mode),
      .desc_test_pulse (desc_test_pulse),
      .desc_window     (desc_window),
      .desc_pre        (desc_pre),
      .desc_latency    (desc_latency),
      .desc_zs         (desc_zs),
      .desc_compress   (1'b0),
      .desc_accept_lost(desc_accept_lost),
      .desc_count      (desc_count),
      .desc_base       (desc_base),
      .desc_space      (desc_space),
      .rd_req          (rd_req),
      .rd_addr         (rd_addr),
      .rd_grant        (rd_grant),
      .rd_data         (rd_data),
      .release_valid   (release_valid),
      .release_words   (release_words),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tlast    (m_axis_tlast),
      .event_sent      (event_sent),
      .data_lost       (data_lost)
  );

  // What one event must carry
  typedef struct packed {
    logic [EVENT_W-1:0]          event_number;
    logic [ECR_W-1:0]            ecr;
    logic [`EB_CROSSING_W-1:0]   crossing;
    logic                        test_pulse;
    logic [`EB_WINDOW_W-1:0]     window;
    logic [`EB_WINDOW_W-1:0]     pre;
    logic [`EB_RO_LATENCY_W-1:0] latency;
    logic                        zs;
    logic                        run;
    logic [`EB_SET_W-1:0]        set;
    logic                        mode;
  } stamp_t;

  function automatic logic header0_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:48] == {`EB_EVENT_MARKER, `EB_EVENT_VERSION} && beat[47:40] == stamp.ecr &&
        beat[39:16] == stamp.event_number && beat[15:12] == 4'h0 && beat[11:0] == stamp.crossing;
  endfunction

  function automatic logic header1_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[55:53] == stamp.window && beat[52:50] == stamp.pre && beat[49] == stamp.zs &&
        beat[47:40] == {1'b0, stamp.latency} && beat[32+`EB_EVFLAG_OVERFLOW] == stamp.run &&
        beat[32+`EB_EVFLAG_TEST_PULSE] == stamp.test_pulse && beat[`EB_HEADER1_SET] == stamp.set &&
        beat[`EB_HEADER1_MODE] == stamp.mode;
  endfunction

  function automatic logic trailer_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:56] == `EB_TRAILER_MARKER && beat[47:24] == stamp.event_number &&
        beat[48+`EB_EVFLAG_OVERFLOW] == stamp.run && beat[48+`EB_EVFLAG_TEST_PULSE] == stamp.test_pulse;
  endfunction

  function automatic logic holds(input stamp_t first, input logic [TALLY_W-1:0] offset,
                                 input stamp_t stamp);
    return first.event_number + EVENT_W'(offset) == stamp.event_number && first.ecr == stamp.ecr &&
        first.crossing == stamp.crossing && first.test_pulse == stamp.test_pulse &&
        first.window == stamp.window && first.pre == stamp.pre && first.latency == stamp.latency &&
        first.zs == stamp.zs && first.run == stamp.run && first.set == stamp.set &&
        first.mode == stamp.mode;
  endfunction

  // stream port
  logic transfer;
  logic trailer_out;
  logic [1:0] beat_reg;

  assign transfer    = m_axis_tvalid && m_axis_tready;
  assign trailer_out = transfer && m_axis_tlast;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_reg <= '0;
    end else if (transfer) begin
      beat_reg <= m_axis_tlast ? 2'd0 : (beat_reg == 2'd2 ? 2'd2 : beat_reg + 1'b1);
    end
  end

  // stream buffer of the packer, walked from the port
  logic [2:0] pack_count;
  logic [1:0] open_beats;
  logic [2:0] buffered_events;
  logic buffer_framed;
  logic buffer_ok;
  logic [TALLY_W-1:0] ahead_reg;
  logic following_reg;
  stamp_t stamp_reg;

  assign pack_count = u_event_out.u_pack.fifo_count_reg;

  always_comb begin
    automatic logic [`EB_AXIS_W:0] entry;
    open_beats      = beat_reg;
    buffered_events = '0;
    buffer_framed   = 1'b1;
    buffer_ok       = 1'b1;
    for (int slot = 0; slot < PACK_DEPTH; slot++) begin
      if (slot < int'(pack_count)) begin
        entry = u_event_out.u_pack.fifo_entry_reg[slot];
        if (entry[`EB_AXIS_W] && open_beats != 2'd2) buffer_framed = 1'b0;
        if (following_reg && TALLY_W'(buffered_events) == ahead_reg) begin
          if (open_beats == 2'd0 && !header0_ok(stamp_reg, entry[`EB_AXIS_W-1:0])) buffer_ok = 1'b0;
          if (open_beats == 2'd1 && !header1_ok(stamp_reg, entry[`EB_AXIS_W-1:0])) buffer_ok = 1'b0;
          if (entry[`EB_AXIS_W] && !trailer_ok(stamp_reg, entry[`EB_AXIS_W-1:0])) buffer_ok = 1'b0;
        end
        if (entry[`EB_AXIS_W]) begin
          buffered_events += 1'b1;
          open_beats = 2'd0;
        end else if (open_beats != 2'd2) begin
          open_beats += 1'b1;
        end
      end
    end
  end

  // event being sent
  logic [2:0] out_state;
  logic out_active;
  logic [TALLY_W-1:0] current_events;
  stamp_t current;

  assign out_state = u_event_out.state_reg;
  assign out_active = out_state != O_IDLE;
  assign current_events = out_active ? TALLY_W'(u_event_out.cur_remaining_reg) : '0;
  assign current = '{
          event_number: u_event_out.cur_event_reg,
          ecr: u_event_out.cur_ecr_reg,
          crossing: u_event_out.cur_crossing_reg,
          test_pulse: u_event_out.cur_test_pulse_reg,
          window: u_event_out.cur_window_reg,
          pre: u_event_out.cur_pre_reg,
          latency: u_event_out.cur_latency_reg,
          zs: u_event_out.cur_zs_reg,
          run: u_event_out.cur_overflow_reg,
          set: u_event_out.cur_set_reg,
          mode: u_event_out.cur_mode_reg
      };

  // Events taken from the descriptor FIFO and not yet through the port
  logic [TALLY_W-1:0] taken_reg;
  logic desc_pop;

  assign desc_pop = u_event_out.desc_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_reg <= '0;
    end else begin
      taken_reg <= taken_reg + (desc_pop ? TALLY_W'(u_event_out.desc_count_mem[u_event_out.desc_rd_ptr_reg]) : '0) -
          TALLY_W'(trailer_out);
    end
  end

  // One event of one descriptor, picked by the solver at the push. While
  // the descriptor waits we count the descriptors ahead of it, and from its
  // pop on the events ahead of its event.
  logic waiting_reg;
  logic [DESC_PTR_W:0] desc_ahead_reg;
  logic [TALLY_W-1:0] offset_reg;
  logic watch_start;
  logic watched_beat;

  assign watch_start  = desc_push && pick && !waiting_reg && !following_reg;
  assign watched_beat = following_reg && ahead_reg == '0 && transfer;

  always_comb begin
    if (watch_start) assume (pick_offset < desc_count);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_reg   <= 1'b0;
      following_reg <= 1'b0;
    end else begin
      if (watch_start) begin
        waiting_reg <= 1'b1;
        desc_ahead_reg <= (DESC_PTR_W + 1)'(u_event_out.desc_fill_reg) - (DESC_PTR_W + 1)'(desc_pop);
        offset_reg <= TALLY_W'(pick_offset);
        stamp_reg <= '{
            event_number: desc_event + EVENT_W'(pick_offset),
            ecr: desc_ecr,
            crossing: desc_crossing,
            test_pulse: desc_test_pulse,
            window: desc_window,
            pre: desc_pre,
            latency: desc_latency,
            zs: desc_zs,
            run: desc_overflow,
            set: desc_set,
            mode: desc_mode
        };
      end else if (waiting_reg && desc_pop) begin
        if (desc_ahead_reg == '0) begin
          waiting_reg   <= 1'b0;
          following_reg <= 1'b1;
          ahead_reg     <= TALLY_W'(buffered_events) + offset_reg - TALLY_W'(trailer_out);
        end else begin
          desc_ahead_reg <= desc_ahead_reg - 1'b1;
        end
      end
      if (following_reg && trailer_out) begin
        if (ahead_reg == '0) following_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

  // Room in the descriptor FIFO is lost only by a push, and reset empties it.
  logic space_held_reg;

  always_ff @(posedge clk) space_held_reg <= !rst_n || (desc_space && !desc_push);

  // previous cycle of the stream
  logic held_reg;
  logic [`EB_AXIS_W-1:0] held_data_reg;
  logic held_last_reg;

  always_ff @(posedge clk) begin
    held_reg      <= rst_n && m_axis_tvalid && !m_axis_tready;
    held_data_reg <= m_axis_tdata;
    held_last_reg <= m_axis_tlast;
  end

  always_comb begin
    if (started && rst_n) begin
      // IV-02
      a_header0 :
      assert (!(watched_beat && beat_reg == 2'd0) || header0_ok(stamp_reg, m_axis_tdata));
      a_header1 :
      assert (!(watched_beat && beat_reg == 2'd1) || header1_ok(stamp_reg, m_axis_tdata));
      a_trailer : assert (!(watched_beat && m_axis_tlast) || trailer_ok(stamp_reg, m_axis_tdata));
      a_no_extra_event : assert (!trailer_out || taken_reg != '0);
      a_taken_bound : assert (taken_reg <= TALLY_W'(2 + (1 << COUNT_W) - 1));
      a_trailer_after_headers : assert (!trailer_out || beat_reg == 2'd2);
      a_space_held : assert (!space_held_reg || desc_space);

      // stream rules
      a_tvalid_held : assert (!held_reg || m_axis_tvalid);
      a_tdata_held :
      assert (!held_reg || (m_axis_tdata == held_data_reg && m_axis_tlast == held_last_reg));
    end
  end

  // Induction helpers
  stamp_t waiting_desc;

  assign waiting_desc = '{
          event_number:
          u_event_out.desc_event_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          ecr: u_event_out.desc_ecr_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)],
          crossing:
          u_event_out.desc_crossing_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          test_pulse:
          u_event_out.desc_test_pulse_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          window:
          u_event_out.desc_window_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          pre: u_event_out.desc_pre_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)],
          latency:
          u_event_out.desc_latency_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          zs: u_event_out.desc_zs_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)],
          run:
          u_event_out.desc_overflow_mem[
          DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)
          ],
          set: u_event_out.desc_set_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)],
          mode: u_event_out.desc_mode_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg+desc_ahead_reg)]
      };

  logic [COUNT_W-1:0] waiting_count;
  logic [TALLY_W-1:0] cur_offset;

  assign waiting_count = u_event_out.desc_count_mem[DESC_PTR_W'(u_event_out.desc_rd_ptr_reg + desc_ahead_reg)];
  assign cur_offset = ahead_reg - TALLY_W'(buffered_events);

  // every descriptor in the FIFO is well formed
  logic descs_ok;

  always_comb begin
    automatic logic [DESC_PTR_W-1:0] slot = u_event_out.desc_rd_ptr_reg;
    descs_ok = 1'b1;
    for (int item = 0; item < DESC_DEPTH; item++) begin
      if (item < int'(u_event_out.desc_fill_reg)) begin
        if (u_event_out.desc_count_mem[slot] == '0) descs_ok = 1'b0;
        if (u_event_out.desc_compress_mem[slot]) descs_ok = 1'b0;
        if (!u_event_out.desc_overflow_mem[slot] && u_event_out.desc_count_mem[slot] != COUNT_W'(1))
          descs_ok = 1'b0;
        if (u_event_out.desc_overflow_mem[slot] &&
            (u_event_out.desc_data_lost_mem[slot] || u_event_out.desc_crossing_mem[slot] != '0))
          descs_ok = 1'b0;
        slot += 1'b1;
      end
    end
  end

`ifndef EB_FORMAL_NO_HELPERS
  always_comb begin
    if (started && rst_n) begin
      h_desc_pointers :
      assert (u_event_out.desc_fill_reg <= 5'(DESC_DEPTH) &&
          u_event_out.desc_wr_ptr_reg == u_event_out.desc_rd_ptr_reg + DESC_PTR_W'(u_event_out.desc_fill_reg));
      h_descs : assert (descs_ok);
      h_current :
      assert (!out_active || (u_event_out.cur_remaining_reg != '0 && (u_event_out.cur_overflow_reg ||
          u_event_out.cur_remaining_reg == COUNT_W'(1)) && !(u_event_out.cur_overflow_reg &&
          u_event_out.cur_data_lost_reg) && (!u_event_out.cur_overflow_reg || u_event_out.cur_crossing_reg == '0)));
      h_taken : assert (taken_reg == TALLY_W'(buffered_events) + current_events);
      h_pack_count : assert (pack_count <= 3'(PACK_DEPTH));
      // compression is tied off here, so the encoder and code packer stay idle
      h_uncompressed : assert (!out_active || !u_event_out.cur_compress_reg);
      h_code_idle : assert (u_event_out.code_empty && !u_event_out.encoder_busy);
      h_buffer_framed : assert (buffer_framed);
      h_open_beats :
      assert ((out_state == O_IDLE || out_state == O_HEAD0) ? open_beats == 2'd0 :
          out_state == O_HEAD1 ? open_beats == 2'd1 : (out_state == O_BODY || out_state == O_TRAIL) &&
          open_beats == 2'd2);
      h_line_empty :
      assert (!(out_state == O_IDLE || out_state == O_TRAIL || (u_event_out.cur_empty &&
          (out_state == O_HEAD0 || out_state == O_HEAD1))) || (u_event_out.u_pack.fill_reg == '0 &&
          !u_event_out.rec_valid_reg && !u_event_out.rec_active_reg));
      h_one_watch : assert (!(waiting_reg && following_reg));
      h_waiting :
      assert (!waiting_reg || (desc_ahead_reg < (DESC_PTR_W + 1)'(u_event_out.desc_fill_reg) &&
          offset_reg < TALLY_W'(waiting_count) && holds(
          waiting_desc, offset_reg, stamp_reg
      )));
      h_following : assert (!following_reg || ahead_reg < taken_reg);
      h_buffer : assert (buffer_ok);
      h_following_current :
      assert (!(following_reg && ahead_reg >= TALLY_W'(buffered_events)) || holds(
          current, cur_offset, stamp_reg
      ));
    end
  end
`endif

  // reachability
  always_comb begin
    if (started && rst_n) begin
      c_watched_run_trailer :
      cover (watched_beat && m_axis_tlast && stamp_reg.run && offset_reg == TALLY_W'(2));
      c_watched_trailer : cover (watched_beat && m_axis_tlast && !stamp_reg.run);
      c_full_descs : cover (u_event_out.desc_fill_reg == 5'(DESC_DEPTH));
      c_two_trailers_buffered : cover (buffered_events == 3'd2);
    end
  end

endmodule
