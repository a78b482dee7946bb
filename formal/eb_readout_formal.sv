// Formal harness of eb_readout: accept order from the accept port to the stream port
`include "eb_defs.vh"

module eb_readout_formal #(
    parameter int NUM_SLICES  = 2,
    parameter int QUEUE_DEPTH = 4,
    parameter int RUN_DEPTH   = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ecr_strobe,
    input logic                        accept,
    input logic                        test_pulse,
    input logic [  `EB_CROSSING_W-1:0] crossing,
    input logic [     `EB_INDEX_W-1:0] index,
    input logic [    `EB_WINDOW_W-1:0] window,
    input logic [    `EB_WINDOW_W-1:0] pre,
    input logic [`EB_RO_LATENCY_W-1:0] latency,
    input logic                        zs,
    input logic [       `EB_TAG_W-1:0] tag_0,
    input logic [       `EB_TAG_W-1:0] tag_24,
    input logic [       `EB_TAG_W-1:0] tag_79,
    input logic [                15:0] busy_level,
    input logic [                 4:0] busy_queue,
    input logic                        m_axis_tready,
    input logic                        pick
);

  localparam int EVENT_W = `EB_EVENT_W;
  localparam int ECR_W = `EB_ECR_COUNT_W;
  localparam int COUNT_W = `EB_RUN_COUNT_W;
  localparam int TALLY_W = 24;
  localparam int DESC_DEPTH = 16;
  localparam int RUN_COUNT_MAX = (1 << COUNT_W) - 1;
  localparam int IN_FLIGHT_MAX = 2 + (1 + DESC_DEPTH + RUN_DEPTH) * RUN_COUNT_MAX + 1 + QUEUE_DEPTH;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Accept numbering as the timing unit does it: an ECR clears the event
  // number and steps the ECR count before an accept of the same cycle.
  logic [EVENT_W-1:0] event_count_reg;
  logic [  ECR_W-1:0] ecr_count_reg;
  logic [EVENT_W-1:0] acc_event;
  logic [  ECR_W-1:0] acc_ecr;

  assign acc_event = ecr_strobe ? '0 : event_count_reg;
  assign acc_ecr   = ecr_strobe ? ecr_count_reg + 1'b1 : ecr_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count_reg <= '0;
      ecr_count_reg   <= '0;
    end else begin
      event_count_reg <= accept ? acc_event + 1'b1 : acc_event;
      ecr_count_reg   <= acc_ecr;
    end
  end

  // Stamped settings take the values left after clamping.
  always_comb begin
    assume (window != '0 && pre < window && latency >= 7'd16 && latency <= 7'd80);
  end

  logic [`EB_AXIS_W-1:0] m_axis_tdata;
  logic                  m_axis_tvalid;
  logic                  m_axis_tlast;
  logic                  busy;
  logic                  overflow;
  logic                  accept_lost;
  logic                  data_lost;
  logic                  event_sent;

  eb_readout #(
      .NUM_SLICES (NUM_SLICES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH)
  ) u_readout (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_0         (tag_0),
      .tag_24        (tag_24),
      .tag_79        (tag_79),
      .sample_word   ('0),
      .result_word   ('0),
      .acc_valid     (accept),
      .acc_event     (acc_event),
      .acc_ecr       (acc_ecr),
      .acc_crossing  (crossing),
      .acc_index     (index),
      .acc_test_pulse(test_pulse),
      .acc_window    (window),
      .acc_pre       (pre),
      .acc_latency   (latency),
      .acc_zs        (zs),
      .acc_compress  (1'b0),
      .busy_level    (busy_level),
      .busy_queue    (busy_queue),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .busy          (busy),
      .overflow      (overflow),
      .accept_lost   (accept_lost),
      .data_lost     (data_lost),
      .event_sent    (event_sent)
  );

  // admission of the registered accept
  logic admitted;
  logic admitted_run;

  assign admitted = u_readout.u_accept_queue.admit_queue || u_readout.u_accept_queue.admit_extend ||
      u_readout.u_accept_queue.admit_new_run;
  assign admitted_run = u_readout.u_accept_queue.admit_extend || u_readout.u_accept_queue.admit_new_run;

  // What an event must carry for one accept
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
  } stamp_t;

  stamp_t arriving;

  assign arriving = '{
          event_number: u_readout.u_accept_queue.acc_event_reg,
          ecr: u_readout.u_accept_queue.acc_ecr_reg,
          crossing: u_readout.u_accept_queue.acc_crossing_reg,
          test_pulse: u_readout.u_accept_queue.acc_test_pulse_reg,
          window: u_readout.u_accept_queue.acc_window_reg,
          pre: u_readout.u_accept_queue.acc_pre_reg,
          latency: u_readout.u_accept_queue.acc_latency_reg,
          zs: u_readout.u_accept_queue.acc_zs_reg,
          run: admitted_run
      };

  function automatic logic header0_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:48] == {`EB_EVENT_MARKER, `EB_EVENT_VERSION} && beat[47:40] == stamp.ecr &&
        beat[39:16] == stamp.event_number && beat[15:12] == 4'h0 &&
        beat[11:0] == (stamp.run ? 12'h000 : stamp.crossing);
  endfunction

  function automatic logic header1_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[55:53] == stamp.window && beat[52:50] == stamp.pre && beat[49] == stamp.zs &&
        beat[47:40] == {1'b0, stamp.latency} && beat[32+`EB_EVFLAG_OVERFLOW] == stamp.run &&
        beat[32+`EB_EVFLAG_TEST_PULSE] == stamp.test_pulse && beat[31] == 1'b0 &&
        (!beat[32+`EB_EVFLAG_EMPTY] || beat[30:16] == 15'h0000);
  endfunction

  function automatic logic trailer_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:56] == `EB_TRAILER_MARKER && beat[47:24] == stamp.event_number &&
        beat[48+`EB_EVFLAG_OVERFLOW] == stamp.run && beat[48+`EB_EVFLAG_TEST_PULSE] == stamp.test_pulse;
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

  // Accepts in flight, and one accept picked by the solver when it is
  // admitted. We follow it by the number of events still ahead of it, so
  // its event is the first trailer after that many others, whatever numbers
  // the counters have wrapped to.
  logic   [TALLY_W-1:0] in_flight_reg;
  logic                 watching_reg;
  logic   [TALLY_W-1:0] ahead_reg;
  stamp_t               stamp_reg;
  logic                 watch_start;
  logic                 watched_beat;

  assign watch_start  = admitted && pick && !watching_reg;
  assign watched_beat = watching_reg && ahead_reg == '0 && transfer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg <= '0;
      watching_reg  <= 1'b0;
      ahead_reg     <= '0;
    end else begin
      in_flight_reg <= in_flight_reg + TALLY_W'(admitted) - TALLY_W'(trailer_out);
      if (watch_start) begin
        watching_reg <= 1'b1;
        ahead_reg    <= in_flight_reg - TALLY_W'(trailer_out);
        stamp_reg    <= arriving;
      end else if (watching_reg && trailer_out) begin
        if (ahead_reg == '0) watching_reg <= 1'b0;
        else ahead_reg <= ahead_reg - 1'b1;
      end
    end
  end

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
`ifndef EB_FORMAL_STREAM_ONLY
      a_header0 :
      assert (!(watched_beat && beat_reg == 2'd0) || header0_ok(stamp_reg, m_axis_tdata));
      a_header1 :
      assert (!(watched_beat && beat_reg == 2'd1) || header1_ok(stamp_reg, m_axis_tdata));
      a_trailer : assert (!(watched_beat && m_axis_tlast) || trailer_ok(stamp_reg, m_axis_tdata));
      a_no_extra_event : assert (!trailer_out || in_flight_reg != '0);
      a_in_flight_bound : assert (in_flight_reg <= TALLY_W'(IN_FLIGHT_MAX));
      a_trailer_after_headers : assert (!trailer_out || beat_reg == 2'd2);
`endif

      // stream rules
      a_tvalid_held : assert (!held_reg || m_axis_tvalid);
      a_tdata_held :
      assert (!held_reg || (m_axis_tdata == held_data_reg && m_axis_tlast == held_last_reg));
    end
  end

  // induction helper of the stream rules
  always_comb begin
    if (started && rst_n) begin
      h_pack_count : assert (u_readout.u_event_out.u_pack.fifo_count_reg <= 3'd4);
    end
  end

  // reachability
  always_comb begin
    if (started && rst_n) begin
      c_watched_trailer : cover (watched_beat && m_axis_tlast);
    end
  end

endmodule
