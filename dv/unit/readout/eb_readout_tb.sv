// Unit test of eb_readout against a model of the admission rules and the event format
`timescale 1ns / 1ps
`include "eb_defs.vh"

// The model computes in int and longint, and the driver and monitor update
// the model with blocking assignments in clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module eb_readout_tb;

  parameter int NUM_SLICES = 16;
  parameter int QUEUE_DEPTH = 16;
  parameter int RUN_DEPTH = 4;

  localparam int CHANNELS = 15 * NUM_SLICES;
  localparam int SLICES_PER_WORD = (NUM_SLICES >= 16) ? 4 : 2;
  localparam int GROUPS = NUM_SLICES / SLICES_PER_WORD;
  localparam int BEATS_PER_WORD = SLICES_PER_WORD * 4;
  localparam int CAPACITY_BEATS = 512 * NUM_SLICES;
  localparam int LEVEL_DEFAULT = CAPACITY_BEATS * 3 / 4;
  localparam int QUEUE_LEVEL_DEFAULT = 12;
  // A window is copied when its oldest row is at most this old when the copy
  // starts, and sent as data lost when it is two or more crossings older.
  localparam int AGE_LIMIT = 128 - (8 * GROUPS + 2 + 14) / 15;
  localparam int ORBIT = 3564;
  localparam int COMPRESSED_SLACK = 80;
  localparam int TAG_W = `EB_TAG_W;
  localparam int HISTORY = 80;

  typedef enum int {
    KIND_DATA,
    KIND_DATA_LOST,
    KIND_EITHER,
    KIND_OVERFLOW
  } kind_t;

  typedef struct {
    int     event_number;
    int     ecr;
    int     crossing;
    int     index;
    longint abs_crossing;
    bit     test_pulse;
    int     window;
    int     pre;
    int     latency;
    bit     zs;
    bit     compress;
    bit     accept_lost;
    bit     first_cycle;
  } accept_t;

  typedef struct {
    accept_t first;
    int      count;
  } run_t;

  typedef struct {
    kind_t   kind;
    accept_t acc;
    int      words;
    bit      ring_overwritten;
  } expect_t;

  // DUT ports
  logic                     clk;
  logic                     rst_n;
  logic [        TAG_W-1:0] tag_0;
  logic [        TAG_W-1:0] tag_24;
  logic [        TAG_W-1:0] tag_79;
  logic [NUM_SLICES*16-1:0] sample_word;
  logic [NUM_SLICES*16-1:0] result_word;
  logic                     acc_valid;
  logic [             23:0] acc_event;
  logic [              7:0] acc_ecr;
  logic [             11:0] acc_crossing;
  logic [             11:0] acc_index;
  logic                     acc_test_pulse;
  logic [              2:0] acc_window;
  logic [              2:0] acc_pre;
  logic [              6:0] acc_latency;
  logic                     acc_zs;
  logic                     acc_compress;
  logic [             15:0] busy_level;
  logic [              4:0] busy_queue;
  logic [             63:0] m_axis_tdata;
  logic                     m_axis_tvalid;
  logic                     m_axis_tready;
  logic                     m_axis_tlast;
  logic                     busy;
  logic                     overflow;
  logic                     accept_lost;
  logic                     data_lost;
  logic                     event_sent;

  eb_readout #(
      .NUM_SLICES (NUM_SLICES),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_0         (tag_0),
      .tag_24        (tag_24),
      .tag_79        (tag_79),
      .sample_word   (sample_word),
      .result_word   (result_word),
      .acc_valid     (acc_valid),
      .acc_event     (acc_event),
      .acc_ecr       (acc_ecr),
      .acc_crossing  (acc_crossing),
      .acc_index     (acc_index),
      .acc_test_pulse(acc_test_pulse),
      .acc_window    (acc_window),
      .acc_pre       (acc_pre),
      .acc_latency   (acc_latency),
      .acc_zs        (acc_zs),
      .acc_compress  (acc_compress),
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

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Every halfword encodes the crossing it belongs to (counted over the whole
  // run, across resets) and its channel, so a row from the wrong crossing or
  // channel shows up as a mismatch. About one word in sixteen has the
  // above-threshold or identified bit set, except in 12 quiet crossings out of
  // every 64, where no word has, so that zero-suppressed windows with no
  // passing channel occur.
  function automatic logic [31:0] mix(longint abs_crossing, int channel, int salt);
    logic [31:0] h;
    h = abs_crossing[31:0] * 32'h9E3779B1 ^ (channel * 32'h85EBCA77) ^ (salt * 32'hC2B2AE3D);
    h = h ^ (h >> 15);
    h = h * 32'h2C1B3C6D;
    h = h ^ (h >> 12);
    h = h * 32'h297A2D39;
    h = h ^ (h >> 15);
    return h;
  endfunction

  function automatic bit quiet(longint abs_crossing);
    return (abs_crossing % 64) < 12;
  endfunction

  // From crossing smooth_start on, the words of most channels follow a slow
  // pedestal with noise of a spread that changes every 64 crossings, so that
  // the compressed records use the small Rice options as well as verbatim.
  // Flag bits are rarer there and most result words are zero.
  longint smooth_start = 64'h7FFF_FFFF_FFFF_FFFF;

  function automatic bit smooth(longint abs_crossing, int channel);
    return (abs_crossing >= smooth_start) && (((abs_crossing / 64) + channel) % 5 != 0);
  endfunction

  function automatic logic [15:0] smooth_sample(longint abs_crossing, int channel);
    logic [31:0] h = mix(abs_crossing, channel, 5);
    int spread = int'(((abs_crossing / 64) + channel) % 12);
    int noise = int'(h[13:0] & ((1 << spread) - 1)) - ((1 << spread) >> 1);
    int pedestal = 4000 + 97 * channel + 3 * int'(abs_crossing % 200);
    return {(h[31:28] == 4'd0) && !quiet(abs_crossing), (h[27:24] == 4'd0), 14'(pedestal + noise)};
  endfunction

  function automatic logic [15:0] sample_value(longint abs_crossing, int channel);
    logic [31:0] h = mix(abs_crossing, channel, 1);
    if (smooth(abs_crossing, channel)) return smooth_sample(abs_crossing, channel);
    return {(h[31:28] == 4'd0) && !quiet(abs_crossing), h[14:0]};
  endfunction

  function automatic logic [15:0] result_value(longint abs_crossing, int channel);
    logic [31:0] h = mix(abs_crossing, channel, 2);
    if (smooth(abs_crossing, channel) && (h[26:25] != 2'b00)) begin
      return {5'd0, (h[31:28] == 4'd0) && !quiet(abs_crossing), 10'd0};
    end
    return {1'b0, h[14:11], (h[31:28] == 4'd0) && !quiet(abs_crossing), h[9:0]};
  endfunction

  // coefficient set of every crossing, carried by its tag
  function automatic logic [1:0] set_value(longint abs_crossing);
    logic [31:0] h = mix(abs_crossing, 0, 3);
    return h[17:16];
  endfunction

  // input mode of every crossing, also carried by its tag
  function automatic logic mode_value(longint abs_crossing);
    logic [31:0] h = mix(abs_crossing, 0, 4);
    return h[5];
  endfunction

  // test knobs, set by the scenario
  int                  seed;
  bit                  reset_request;
  int                  ready_percent;
  bit                  stall;
  int                  gap_mean;
  int                  gap_min;
  int                  short_gap_percent;
  bit                  accepts_on;
  int                  set_window;
  int                  set_pre;
  int                  set_latency;
  bit                  set_zs;
  bit                  set_compress;
  int                  tp_percent;
  int                  ecr_percent;
  bit                  commit_request;
  int                  commit_level;
  int                  commit_queue;

  // tag generator
  int                  gen_phase;
  int                  gen_crossing;
  int                  gen_index;
  longint              gen_abs;
  bit                  gen_commit;
  bit                  in_reset;
  longint              reset_abs;
  logic    [TAG_W-1:0] tag_history            [HISTORY];
  longint              abs_history            [HISTORY];

  // accept generator
  int                  gap_left;
  int                  next_event;
  int                  next_ecr;

  // model
  accept_t             queue_model            [      $];
  run_t                run_model              [      $];
  bit                  order_model            [      $];
  bit                  last_is_run;
  bit                  lost_pending;
  expect_t             expected               [      $];
  int                  expected_words;
  int                  expected_data_words;
  bit                  prev_acc_valid;
  accept_t             prev_acc;
  accept_t             drive_acc;
  int                  active_level;
  int                  active_queue;
  int                  rows_written;

  // checks and counters
  int                  errors;
  logic    [     63:0] beats                  [      $];
  bit                  expect_overflow_pulse;
  bit                  expect_lost_pulse;
  bit                  expect_sent_pulse;
  bit                  expect_data_lost_pulse;
  int                  need_busy_run;
  int                  allow_idle_run;
  longint              cycle;
  int                  count_data;
  int                  count_data_lost;
  int                  count_overflow;
  int                  count_accept_lost;
  int                  count_zs_events;
  int                  count_either;
  int                  count_runs;
  int                  count_busy_checks;
  int                  count_first_cycle_lost;
  int                  count_lost_flag;
  int                  count_long_runs;
  int                  count_busy_fill;
  int                  count_busy_queue;
  int                  count_idle;
  int                  count_set              [      4];
  int                  count_mode             [      2];
  int                  count_lost_mode;
  int                  count_zs_none;
  int                  count_ring_overwritten;
  int                  count_compressed;
  int                  count_compressed_zs;
  int                  count_compressed_none;
  int                  count_compressed_empty;
  int                  count_records;
  int                  count_option           [     16];
  int                  count_option_flags;
  int                  count_option_result;
  bit                  first_cycle;
  longint              wrap_start;

  // measurements
  bit                  measure;
  longint              copy_start_cycle;
  longint              copy_cycles_sum;
  int                  copy_count;
  int                  copy_cycles_max;
  int                  event_ready_cycles;
  int                  event_cycles;
  bit                  event_port_ready;
  bit                  copy_running;
  int                  count_compressed_timed;
  int                  compressed_slack_max;
  longint              out_beats_sum;
  longint              out_ready_sum;
  int                  busy_crossings;
  int                  measured_crossings;
  int                  measured_overflow;
  int                  measured_data_lost;

  function automatic int random_range(int low, int high);
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int geometric_gap(int mean, int minimum);
    int  gap;
    real u;
    u   = real'($urandom % 1000000 + 1) / 1000001.0;
    gap = minimum + int'(-$ln(u) * real'(mean - minimum));
    return gap;
  endfunction

  // drive the next cycle
  always @(negedge clk) begin
    logic [TAG_W-1:0] tag;

    rst_n = !reset_request;

    if (!rst_n) begin
      in_reset = 1'b1;
      tag_0    = '0;
      for (int i = 0; i < HISTORY; i++) begin
        tag_history[i] = '0;
        abs_history[i] = 0;
      end
    end else begin
      if (in_reset) begin
        in_reset     = 1'b0;
        gen_phase    = 0;
        gen_crossing = 0;
        gen_index    = 0;
        gen_abs      = gen_abs + 1;
        reset_abs    = gen_abs;
        gen_commit   = 1'b0;
        first_cycle  = 1'b1;
      end else if (gen_phase == 14) begin
        gen_phase    = 0;
        gen_crossing = (gen_crossing + 1) % ORBIT;
        gen_index    = (gen_index + 1) % 4096;
        gen_abs      = gen_abs + 1;
        gen_commit   = 1'b0;
      end else begin
        gen_phase = gen_phase + 1;
      end
      if ((gen_phase == 0) && commit_request) begin
        gen_commit     = 1'b1;
        commit_request = 1'b0;
        busy_level     = 16'(commit_level);
        busy_queue     = 5'(commit_queue);
      end
      tag                      = '0;
      tag[`EB_TAG_PHASE]       = 4'(gen_phase);
      tag[`EB_TAG_CROSSING]    = 12'(gen_crossing);
      tag[`EB_TAG_INDEX]       = 12'(gen_index);
      tag[`EB_TAG_ORBIT_START] = (gen_crossing == 0);
      tag[`EB_TAG_COMMIT]      = gen_commit;
      tag[`EB_TAG_SYNC]        = 1'b1;
      tag[`EB_TAG_VALID]       = 1'b1;
      tag[`EB_TAG_SET]         = set_value(gen_abs);
      tag[`EB_TAG_SETS_ON]     = 1'b1;
      tag[`EB_TAG_OVERSAMPLED] = mode_value(gen_abs);
      tag_0                    = tag;
      for (int i = HISTORY - 1; i > 0; i--) begin
        tag_history[i] = tag_history[i-1];
        abs_history[i] = abs_history[i-1];
      end
      tag_history[0] = tag;
      abs_history[0] = gen_abs;
    end
    tag_24 = tag_history[24];
    tag_79 = tag_history[79];

    // slice words; junk where the tag is not valid
    for (int s = 0; s < NUM_SLICES; s++) begin
      automatic int c24 = int'(tag_24[`EB_TAG_PHASE]);
      automatic int c79 = int'(tag_79[`EB_TAG_PHASE]);
      sample_word[s*16+:16] = tag_24[`EB_TAG_VALID] ? sample_value(abs_history[24], 15 * s + c24) :
          16'($urandom);
      result_word[s*16+:16] = tag_79[`EB_TAG_VALID] ? result_value(abs_history[79], 15 * s + c79) :
          16'($urandom);
    end

    // accepts
    acc_valid = 1'b0;
    if (gap_left > 0) begin
      gap_left--;
    end
    if (accepts_on && (gap_left == 0)) begin
      if (random_range(0, 99) < ecr_percent) begin
        next_ecr   = (next_ecr + 1) % 256;
        next_event = 0;
      end
      drive_acc.event_number = next_event;
      drive_acc.ecr          = next_ecr;
      drive_acc.crossing     = gen_crossing;
      drive_acc.index        = gen_index;
      drive_acc.abs_crossing = gen_abs;
      drive_acc.test_pulse   = (random_range(0, 99) < tp_percent);
      drive_acc.window       = set_window;
      drive_acc.pre          = set_pre;
      drive_acc.latency      = set_latency;
      drive_acc.zs           = set_zs;
      drive_acc.compress     = set_compress;
      drive_acc.accept_lost  = 1'b0;
      drive_acc.first_cycle  = first_cycle;
      acc_valid              = rst_n;
      acc_event              = 24'(next_event);
      acc_ecr                = 8'(next_ecr);
      acc_crossing           = 12'(gen_crossing);
      acc_index              = 12'(gen_index);
      acc_test_pulse         = drive_acc.test_pulse;
      acc_window             = 3'(set_window);
      acc_pre                = 3'(set_pre);
      acc_latency            = 7'(set_latency);
      acc_zs                 = set_zs;
      acc_compress           = set_compress;
      if (rst_n) begin
        next_event = (next_event + 1) % (1 << 24);
      end
      gap_left = (random_range(0, 99) < short_gap_percent) ? random_range(1, 14) :
          geometric_gap(gap_mean, gap_min);
    end

    m_axis_tready = !stall && (random_range(0, 99) < ready_percent);
    first_cycle   = 1'b0;
  end

  // model of admission, in the cycle after the accept
  task automatic model_admit(accept_t a);
    bit queue_room = (queue_model.size() < QUEUE_DEPTH);
    bit run_room = (run_model.size() < RUN_DEPTH);
    if (queue_room && run_room) begin
      a.accept_lost = lost_pending;
      lost_pending  = 1'b0;
      last_is_run   = 1'b0;
      queue_model.push_back(a);
      order_model.push_back(1'b0);
    end else if (last_is_run && (run_model.size() != 0) && (run_model[$].first.ecr == a.ecr) &&
                 (run_model[$].first.test_pulse == a.test_pulse) && (run_model[$].first.window == a.window) &&
                 (run_model[$].first.pre == a.pre) && (run_model[$].first.latency == a.latency) &&
                 (run_model[$].first.zs == a.zs) && (run_model[$].first.compress == a.compress) &&
                 (run_model[$].count < 65535) &&
                 (a.event_number != 0) &&
                 (a.event_number == (run_model[$].first.event_number + run_model[$].count) % (1 << 24))) begin
      run_model[$].count++;
      expect_overflow_pulse = 1'b1;
      count_overflow++;
    end else if (run_room) begin
      run_t run;
      a.accept_lost = lost_pending;
      lost_pending  = 1'b0;
      last_is_run   = 1'b1;
      run.first     = a;
      run.count     = 1;
      run_model.push_back(run);
      order_model.push_back(1'b1);
      expect_overflow_pulse = 1'b1;
      count_overflow++;
      count_runs++;
    end else begin
      lost_pending      = 1'b1;
      last_is_run       = 1'b0;
      expect_lost_pulse = 1'b1;
      count_accept_lost++;
    end
  endtask

  // a queued accept leaves the queue: copy or data lost by the age of its window
  task automatic model_pop_queue();
    expect_t e;
    longint  oldest;
    longint  age;
    longint  central;
    if ((order_model.size() == 0) || order_model[0]) begin
      $error("queue popped while the oldest item is %s",
             (order_model.size() == 0) ? "absent" : "a run");
      errors++;
      return;
    end
    void'(order_model.pop_front());
    e.acc = queue_model.pop_front();
    oldest = e.acc.abs_crossing - e.acc.latency - e.acc.pre;
    age = gen_abs - oldest;
    e.words = (e.acc.window + 1) * GROUPS;
    // The ring entry of the central crossing was rewritten by a crossing
    // with a nonzero set or mode, so a stale read would show in the header.
    central = e.acc.abs_crossing - e.acc.latency;
    e.ring_overwritten = (central >= reset_abs) && (gen_abs - central >= 130) &&
        ((set_value(central + 128) != 0) || mode_value(central + 128));
    if (oldest < reset_abs) begin
      e.kind = KIND_DATA_LOST;
    end else if (age <= AGE_LIMIT) begin
      e.kind = KIND_DATA;
    end else if (age >= AGE_LIMIT + 2) begin
      e.kind = KIND_DATA_LOST;
    end else begin
      e.kind = KIND_EITHER;
    end
    expected.push_back(e);
    if (e.kind != KIND_DATA_LOST) expected_words += e.words;
    if (e.kind == KIND_DATA) expected_data_words += e.words;
  endtask

  task automatic model_pop_run();
    run_t run;
    if ((order_model.size() == 0) || !order_model[0]) begin
      $error("run popped while the oldest item is %s",
             (order_model.size() == 0) ? "absent" : "a queue entry");
      errors++;
      return;
    end
    void'(order_model.pop_front());
    run = run_model.pop_front();
    if (run.count == 65535) count_long_runs++;
    for (int i = 0; i < run.count; i++) begin
      expect_t e;
      e.kind = KIND_OVERFLOW;
      e.acc = run.first;
      e.acc.event_number = (run.first.event_number + i) % (1 << 24);
      e.acc.accept_lost = (i == 0) && run.first.accept_lost;
      e.words = 0;
      e.ring_overwritten = 1'b0;
      expected.push_back(e);
    end
  endtask

  // Expected beats of one event. The records chosen are also returned, with
  // their channels, for the decoder of a compressed event, whose body beats
  // are then left out.
  function automatic void build_event(expect_t e, bit lost, ref logic [63:0] out[$],
                                      ref int rec_channel[$], ref logic [15:0] rec_words[$]);
    logic [7:0] flags;
    logic [15:0] hw[$];
    bit empty = (e.kind == KIND_OVERFLOW) || lost;
    longint central = e.acc.abs_crossing - e.acc.latency;
    logic [11:0] central_index = 12'((e.acc.index - e.acc.latency + 4096) % 4096);

    flags = '0;
    flags[`EB_EVFLAG_OVERFLOW] = (e.kind == KIND_OVERFLOW);
    flags[`EB_EVFLAG_DATA_LOST] = lost;
    flags[`EB_EVFLAG_ACCEPT_LOST] = e.acc.accept_lost;
    flags[`EB_EVFLAG_TEST_PULSE] = e.acc.test_pulse;
    flags[`EB_EVFLAG_ZS] = e.acc.zs && !empty;
    flags[`EB_EVFLAG_EMPTY] = empty;

    out.delete();
    out.push_back({
                  8'hEB,
                  8'h04,
                  8'(e.acc.ecr),
                  24'(e.acc.event_number),
                  4'h0,
                  (e.kind == KIND_OVERFLOW) ? 12'h000 : 12'(e.acc.crossing)
                  });
    out.push_back({
                  8'(CHANNELS),
                  3'(e.acc.window),
                  3'(e.acc.pre),
                  e.acc.zs,
                  e.acc.compress,
                  8'(e.acc.latency),
                  flags,
                  1'b0,
                  empty ? 1'b0 : mode_value(central),
                  empty ? 2'b00 : set_value(central),
                  empty ? 12'h000 : central_index,
                  16'h0000
                  });
    rec_channel.delete();
    rec_words.delete();
    if (!empty) begin
      for (int g = 0; g < CHANNELS; g++) begin
        logic [15:0] record[$];
        bit pass = 1'b0;
        for (int k = 0; k < e.acc.window; k++) begin
          logic [15:0] value = sample_value(central - e.acc.pre + k, g);
          record.push_back(value);
          pass |= value[`EB_SAMPLE_ABOVE];
        end
        record.push_back(result_value(central, g));
        pass |= record[$][`EB_RESULT_ID];
        if (!e.acc.zs) begin
          hw = {hw, record};
        end else if (pass) begin
          hw.push_back(16'(g));
          hw = {hw, record};
        end
        if (!e.acc.zs || pass) begin
          rec_channel.push_back(g);
          rec_words = {rec_words, record};
        end
      end
      while ((hw.size() % 4) != 0) hw.push_back(16'h0000);
      for (int i = 0; i < hw.size() && !e.acc.compress; i += 4) begin
        out.push_back({hw[i], hw[i+1], hw[i+2], hw[i+3]});
      end
    end
    out.push_back({
                  8'hE0,
                  flags,
                  24'(e.acc.event_number),
                  e.acc.compress ? 8'(rec_channel.size()) : 8'h00,
                  16'(out.size() + 1)
                  });
  endfunction

  // Record code lengths by the interface formula, options 0 to 13 and 15
  function automatic int code_length(int option, int window, bit zs, logic [15:0] words[$],
                                     int first);
    int length;
    bit flag = 1'b0;
    if (option == 15) return 8 * zs + 4 + 16 * (window + 1);
    for (int i = 0; i < window; i++) flag |= (words[first+i][15:14] != 2'b00);
    length = 8 * zs + 4 + 1 + 2 * window * flag + 14 + 1 + 16 * (words[first+window] != 16'h0000);
    for (int i = 1; i < window; i++) begin
      int d = int'(words[first+i][13:0]) - int'(words[first+i-1][13:0]);
      int m = (d >= 0) ? 2 * d : -2 * d - 1;
      length += (m >> option) + 1 + option;
    end
    return length;
  endfunction

  // Reference decoder of a compressed body, written from the interface text.
  // It reads the records one by one, compares them with those expected,
  // checks that each was sent with the shortest option (the lowest of equal
  // ones), and that the padding is zero and no beat is left over.
  logic [63:0] code_beats[$];
  int          code_bit;

  function automatic int take_bits(int count);
    int value = 0;
    for (int i = 0; i < count; i++) begin
      int beat = code_bit / 64;
      value = value * 2;
      if (beat < code_beats.size()) value += int'(code_beats[beat][63-(code_bit%64)]);
      code_bit++;
    end
    return value;
  endfunction

  function automatic string decode_body(int window, bit zs, int rec_channel[$],
                                        logic [15:0] rec_words[$]);
    int records = rec_channel.size();
    code_bit = 0;
    for (int r = 0; r < records; r++) begin
      int first = r * (window + 1);
      int start = code_bit;
      int option;
      int best = 15;
      logic [15:0] got[$];
      if (code_bit >= 64 * code_beats.size())
        return $sformatf("record %0d starts past the body", r);
      if (zs) begin
        int channel = take_bits(8);
        if (channel != rec_channel[r])
          return $sformatf("record %0d: channel %0d, expected %0d", r, channel, rec_channel[r]);
      end
      option = take_bits(4);
      if (option == 14) return $sformatf("record %0d: option 14", r);
      if (option == 15) begin
        for (int i = 0; i <= window; i++) got.push_back(16'(take_bits(16)));
      end else begin
        bit flag = take_bits(1) != 0;
        bit want_flag = 1'b0;
        logic [1:0] flags[8];
        int x;
        for (int i = 0; i < window; i++) flags[i] = flag ? 2'(take_bits(2)) : 2'b00;
        x = take_bits(14);
        got.push_back({flags[0], 14'(x)});
        for (int i = 1; i < window; i++) begin
          int q = 0;
          int m;
          while (take_bits(
              1
          ) == 0) begin
            q++;
            if (q > 40000) return $sformatf("record %0d: unary code without end", r);
          end
          m = (q << option) + take_bits(option);
          x += (m % 2 == 0) ? m / 2 : -(m + 1) / 2;
          if (x < 0 || x > 16383)
            return $sformatf("record %0d: sample %0d decodes to %0d", r, i, x);
          got.push_back({flags[i], 14'(x)});
        end
        got.push_back(take_bits(1) != 0 ? 16'(take_bits(16)) : 16'h0000);
        if (flag) count_option_flags++;
        if (got[window] != 16'h0000) count_option_result++;
        for (int i = 0; i < window; i++) want_flag |= (rec_words[first+i][15:14] != 2'b00);
        if (flag != want_flag)
          return $sformatf("record %0d: flag bit %0b, expected %0b", r, flag, want_flag);
      end
      for (int i = 0; i <= window; i++) begin
        if (got[i] !== rec_words[first+i]) begin
          return $sformatf(
              "record %0d (channel %0d) word %0d: decoded %04h, expected %04h",
              r,
              rec_channel[r],
              i,
              got[i],
              rec_words[first+i]
          );
        end
      end
      for (int k = 13; k >= 0; k--) begin
        if (code_length(
                k, window, zs, rec_words, first
            ) <= code_length(
                best, window, zs, rec_words, first
            ))
          best = k;
      end
      if (option != best)
        return $sformatf("record %0d: option %0d sent, %0d is the shortest", r, option, best);
      if (code_bit - start != code_length(option, window, zs, rec_words, first)) begin
        return $sformatf(
            "record %0d: %0d bits, the formula gives %0d",
            r,
            code_bit - start,
            code_length(
                option, window, zs, rec_words, first
            )
        );
      end
      count_option[option]++;
      count_records++;
    end
    if (code_beats.size() != (code_bit + 63) / 64) begin
      return $sformatf("%0d record beats for %0d bits", code_beats.size(), code_bit);
    end
    while (code_bit < 64 * code_beats.size()) begin
      if (take_bits(1) != 0) return $sformatf("padding bit %0d is set", code_bit - 1);
    end
    return "";
  endfunction

  task automatic check_event();
    expect_t e;
    logic [63:0] want[$];
    int rec_channel[$];
    logic [15:0] rec_words[$];
    bit lost;
    int shown = 0;
    if (expected.size() == 0) begin
      $error("event %0d sent with nothing expected", beats[$][47:24]);
      errors++;
      return;
    end
    e = expected.pop_front();
    if (e.kind inside {KIND_DATA, KIND_EITHER}) expected_words -= e.words;
    if (e.kind == KIND_DATA) expected_data_words -= e.words;
    case (e.kind)
      KIND_DATA: lost = 1'b0;
      KIND_DATA_LOST: lost = 1'b1;
      KIND_EITHER: begin
        lost = (beats.size() > 1) && beats[1][32+`EB_EVFLAG_DATA_LOST];
        count_either++;
      end
      default: lost = 1'b0;
    endcase
    build_event(e, lost, want, rec_channel, rec_words);
    // With the port ready throughout and no copy sharing the derandomizer, an
    // event with records takes the largest of one cycle per record, one per
    // beat and one per window row of every slice read, plus the pipeline.
    if (e.acc.compress && (e.kind == KIND_DATA) && !lost && event_port_ready &&
        (rec_channel.size() != 0)) begin
      automatic int load_cycles = NUM_SLICES * (e.acc.window + 1);
      automatic
      int
      record_cycles = (rec_channel.size() > beats.size()) ? rec_channel.size() : beats.size();
      automatic int floor_cycles = (load_cycles > record_cycles) ? load_cycles : record_cycles;
      automatic int slack = event_cycles - floor_cycles;
      count_compressed_timed++;
      if (slack > compressed_slack_max) compressed_slack_max = slack;
      if (slack > COMPRESSED_SLACK) begin
        $error("event %0d, compressed with W %0d zs %0b: %0d cycles for %0d records in %0d beats",
               e.acc.event_number, e.acc.window, e.acc.zs, event_cycles, rec_channel.size(),
               beats.size());
        errors++;
      end
    end
    // A compressed event is checked as header, decoded body and trailer. The
    // decoder holds the body to its bit count, so the trailer's beat count is
    // taken from the beats sent, and the body beats leave the comparison.
    if (e.acc.compress && (beats.size() >= 3)) begin
      string why;
      logic [63:0] trailer_beat = beats[$];
      code_beats.delete();
      for (int i = 2; i < beats.size() - 1; i++) code_beats.push_back(beats[i]);
      want[$][15:0] = 16'(beats.size());
      beats = {beats[0], beats[1], trailer_beat};
      why = decode_body(e.acc.window, e.acc.zs, rec_channel, rec_words);
      if (why != "") begin
        $error("event %0d, compressed with W %0d zs %0b: %s", e.acc.event_number, e.acc.window,
               e.acc.zs, why);
        errors++;
      end
    end
    if (want.size() != beats.size()) begin
      $error("event %0d: %0d beats sent, %0d expected (kind %s)", e.acc.event_number, beats.size(),
             want.size(), e.kind.name());
      errors++;
    end
    for (int i = 0; i < want.size() && i < beats.size(); i++) begin
      if (want[i] !== beats[i]) begin
        if (shown < 4) begin
          $error("event %0d beat %0d: sent %016h, expected %016h (kind %s)", e.acc.event_number, i,
                 beats[i], want[i], e.kind.name());
        end
        shown++;
      end
    end
    if (shown != 0) errors++;
    if (e.acc.accept_lost) count_lost_flag++;
    if (e.acc.compress && ((e.kind == KIND_OVERFLOW) || lost)) count_compressed_empty++;
    if (e.kind == KIND_OVERFLOW) begin
    end else if (lost) begin
      count_data_lost++;
      if (e.acc.first_cycle) count_first_cycle_lost++;
      if (e.ring_overwritten) count_ring_overwritten++;
      if (mode_value(e.acc.abs_crossing - e.acc.latency)) count_lost_mode++;
    end else begin
      count_data++;
      if (e.acc.zs) count_zs_events++;
      if (e.acc.zs && (rec_channel.size() == 0)) count_zs_none++;
      if (e.acc.compress) count_compressed++;
      if (e.acc.compress && e.acc.zs) count_compressed_zs++;
      if (e.acc.compress && (rec_channel.size() == 0)) count_compressed_none++;
      count_set[set_value(e.acc.abs_crossing-e.acc.latency)]++;
      count_mode[mode_value(e.acc.abs_crossing-e.acc.latency)]++;
    end
    if (measure && (e.kind != KIND_OVERFLOW)) begin
      if (lost) measured_data_lost++;
      else begin
        out_beats_sum += beats.size();
        out_ready_sum += event_ready_cycles;
      end
    end
    if (measure && (e.kind == KIND_OVERFLOW)) measured_overflow++;
  endtask

  // Fill bounds of the derandomizer from the model. The first three events
  // still to be sent may already have released their words.
  function automatic int fill_upper();
    return expected_words * BEATS_PER_WORD;
  endfunction

  function automatic int fill_lower();
    int total = expected_data_words;
    for (int i = 0; i < 3 && i < expected.size(); i++) begin
      if (expected[i].kind == KIND_DATA) total -= expected[i].words;
    end
    return total * BEATS_PER_WORD;
  endfunction

  task automatic model_reset();
    copy_running = 1'b0;
    queue_model.delete();
    run_model.delete();
    order_model.delete();
    expected.delete();
    expected_words      = 0;
    expected_data_words = 0;
    beats.delete();
    last_is_run            = 1'b0;
    lost_pending           = 1'b0;
    prev_acc_valid         = 1'b0;
    expect_overflow_pulse  = 1'b0;
    expect_lost_pulse      = 1'b0;
    expect_sent_pulse      = 1'b0;
    expect_data_lost_pulse = 1'b0;
    active_level           = LEVEL_DEFAULT;
    active_queue           = QUEUE_LEVEL_DEFAULT;
    rows_written           = 0;
    need_busy_run          = 0;
    allow_idle_run         = 0;
  endtask

  // monitor, on the values of the cycle that ends
  logic reset_before = 1'b0;

  always @(posedge clk) begin
    cycle++;
    // the outputs follow the unit in the first reset cycle
    if (reset_before && (m_axis_tvalid || !busy)) begin
      $error("TVALID %0b busy %0b after a reset cycle", m_axis_tvalid, busy);
      errors++;
    end
    reset_before = !rst_n;
    if (!rst_n) begin
      model_reset();
    end else begin
      // status pulses of the previous cycle's decisions
      if (overflow !== expect_overflow_pulse) begin
        $error("overflow pulse %0b, expected %0b", overflow, expect_overflow_pulse);
        errors++;
      end
      if (accept_lost !== expect_lost_pulse) begin
        $error("accept_lost pulse %0b, expected %0b", accept_lost, expect_lost_pulse);
        errors++;
      end
      if (event_sent !== expect_sent_pulse) begin
        $error("event_sent pulse %0b, expected %0b", event_sent, expect_sent_pulse);
        errors++;
      end
      if (data_lost !== expect_data_lost_pulse) begin
        $error("data_lost pulse %0b, expected %0b", data_lost, expect_data_lost_pulse);
        errors++;
      end
      expect_overflow_pulse  = 1'b0;
      expect_lost_pulse      = 1'b0;
      expect_sent_pulse      = 1'b0;
      expect_data_lost_pulse = 1'b0;

      if (prev_acc_valid) model_admit(prev_acc);
      if (dut.u_copy_engine.queue_pop) begin
        model_pop_queue();
        copy_start_cycle = cycle;
        copy_running     = 1'b1;
      end
      if (dut.u_copy_engine.run_pop) model_pop_run();
      if (dut.u_copy_engine.desc_push && !dut.u_copy_engine.desc_overflow && !dut.u_copy_engine.desc_data_lost) begin
        automatic int span = int'(cycle - copy_start_cycle);
        copy_running = 1'b0;
        copy_cycles_sum += span;
        copy_count++;
        if (span > copy_cycles_max) copy_cycles_max = span;
      end

      // stream
      if (m_axis_tvalid && (beats.size() == 0)) begin
        event_ready_cycles = 0;
        event_cycles       = 0;
        event_port_ready   = 1'b1;
      end
      if ((beats.size() != 0) || m_axis_tvalid) begin
        event_cycles++;
        if (!m_axis_tready || copy_running) event_port_ready = 1'b0;
      end
      if (m_axis_tready && ((beats.size() != 0) || m_axis_tvalid)) event_ready_cycles++;
      if (m_axis_tvalid && m_axis_tready) begin
        beats.push_back(m_axis_tdata);
        if (m_axis_tlast) begin
          check_event();
          expect_sent_pulse      = 1'b1;
          expect_data_lost_pulse = m_axis_tdata[48+`EB_EVFLAG_DATA_LOST];
          beats.delete();
        end
      end

      // busy, with three cycles for the conditions to reach the output
      if (tag_0[`EB_TAG_COMMIT] && (tag_0[`EB_TAG_PHASE] == 0)) begin
        active_level = busy_level;
        active_queue = busy_queue;
      end
      begin
        automatic bit rows_low = (rows_written < 128);
        automatic bit queue_high = (queue_model.size() >= active_queue);
        automatic bit runs = (run_model.size() != 0);
        automatic bit need_busy = rows_low || queue_high || runs || (fill_lower() >= active_level);
        automatic bit fill_low = (fill_upper() < active_level);
        automatic bit allow_idle = !rows_low && !queue_high && !runs && fill_low;
        need_busy_run  = need_busy ? need_busy_run + 1 : 0;
        allow_idle_run = allow_idle ? allow_idle_run + 1 : 0;
        if ((need_busy_run > 3) && !busy) begin
          $error("busy low: rows %0d queue %0d fill >= %0d level %0d", rows_written,
                 queue_model.size(), fill_lower(), active_level);
          errors++;
        end
        if ((allow_idle_run > 3) && busy) begin
          $error("busy high: rows %0d queue %0d/%0d fill <= %0d level %0d", rows_written,
                 queue_model.size(), active_queue, fill_upper(), active_level);
          errors++;
        end
        if ((need_busy_run > 3) || (allow_idle_run > 3)) count_busy_checks++;
        if ((need_busy_run > 3) && !rows_low && !queue_high) count_busy_fill++;
        if ((need_busy_run > 3) && !rows_low && queue_high) count_busy_queue++;
        if (allow_idle_run > 3) count_idle++;
      end
      if (tag_79[`EB_TAG_VALID] && (tag_79[`EB_TAG_PHASE] == 14)) rows_written++;

      if (measure && (tag_0[`EB_TAG_PHASE] == 0)) begin
        measured_crossings++;
        if (busy) busy_crossings++;
      end

      prev_acc_valid = acc_valid;
      prev_acc       = drive_acc;
    end
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  end

  // scenario helpers
  task automatic run_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  // Knobs change just after a rising edge, half a cycle before the driver
  // reads them.
  task automatic pulse_reset(int n);
    @(posedge clk);
    reset_request = 1'b1;
    repeat (n) @(posedge clk);
    reset_request = 1'b0;
  endtask

  task automatic random_settings();
    set_window  = random_range(1, 7);
    set_pre     = random_range(0, set_window - 1);
    set_latency = random_range(16, 80);
    set_zs      = (random_range(0, 1) == 1);
  endtask

  task automatic commit_busy(int level, int queue_level);
    commit_level   = level;
    commit_queue   = queue_level;
    commit_request = 1'b1;
    wait (!commit_request);
  endtask

  task automatic drain(int limit);
    int waited = 0;
    accepts_on    = 1'b0;
    stall         = 1'b0;
    ready_percent = 100;
    while (((expected.size() != 0) || (order_model.size() != 0) || (beats.size() != 0) || prev_acc_valid ||
            (gap_left > 0 && accepts_on)) && (waited < limit)) begin
      @(posedge clk);
      waited++;
    end
    run_cycles(40);
    if ((expected.size() != 0) || (order_model.size() != 0) || m_axis_tvalid) begin
      $error("drain: %0d events and %0d items left after %0d cycles", expected.size(),
             order_model.size(), waited);
      errors++;
    end
  endtask

  // random stalls of TREADY
  task automatic stall_for(int n);
    stall = 1'b1;
    run_cycles(n);
    stall = 1'b0;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n             = 1'b0;
    m_axis_tready     = 1'b0;
    errors            = 0;
    cycle             = 0;
    reset_request     = 1'b1;
    ready_percent     = 75;
    stall             = 1'b0;
    gap_mean          = 400;
    gap_min           = 1;
    short_gap_percent = 10;
    accepts_on        = 1'b0;
    set_window        = 5;
    set_pre           = 2;
    set_latency       = 40;
    set_zs            = 1'b0;
    set_compress      = 1'b0;
    tp_percent        = 5;
    ecr_percent       = 2;
    commit_request    = 1'b0;
    busy_level        = 16'(LEVEL_DEFAULT);
    busy_queue        = 5'(QUEUE_LEVEL_DEFAULT);
    gen_abs           = 1000;
    in_reset          = 1'b1;
    gap_left          = 0;
    next_event        = 0;
    next_ecr          = 0;
    measure           = 1'b0;
    first_cycle       = 1'b0;
    acc_valid         = 1'b0;
    model_reset();

    // the decoder on the example of the interface text
    begin
      string why;
      int channel[$] = '{37};
      logic [15:0] words[$] = '{16'd40, 16'd42, 16'd41, 16'd41, 16'd45, 16'd0};
      code_beats = '{64'h2510_0505_C100_0000};
      why = decode_body(5, 1'b1, channel, words);
      if (why != "" || count_option[1] != 1) begin
        $error("decoder on the interface example: %s", why);
        errors++;
      end
      count_option[1] = 0;
      count_records   = 0;
    end

    // reset, then an accept in the first cycle after it: the window was never written
    run_cycles(5);
    reset_request = 1'b0;
    accepts_on    = 1'b1;
    gap_left      = 0;
    $display("[%0d] random traffic", cycle);

    // random traffic with settings changes and stalls
    for (int block = 0; block < 14; block++) begin
      random_settings();
      gap_mean      = random_range(100, 600);
      ready_percent = random_range(40, 100);
      // the longest and the shortest records at full rate
      if (block == 12) begin
        set_window    = 7;
        set_zs        = 1'b1;
        gap_mean      = 100;
        ready_percent = 100;
      end else if (block == 13) begin
        set_window    = 1;
        set_pre       = 0;
        set_zs        = 1'b0;
        ready_percent = 100;
      end
      run_cycles(random_range(1500, 3500));
      if (random_range(0, 2) == 0) stall_for(random_range(50, 1500));
    end

    // overflow bursts with ECRs and test pulses mixed in
    $display("[%0d] overflow bursts", cycle);
    // Odd bursts keep one run growing until the settings change in the
    // middle, which must start a new run.
    for (int burst = 0; burst < 8; burst++) begin
      random_settings();
      stall             = 1'b1;
      gap_mean          = 3;
      gap_min           = 1;
      short_gap_percent = 50;
      tp_percent        = (burst % 2 == 1) ? 0 : 30;
      ecr_percent       = (burst % 2 == 1) ? 0 : 8;
      run_cycles(random_range(100, 300));
      if (burst % 2 == 1) begin
        case (burst)
          1: set_window = (set_window % 7) + 1;
          3: set_latency = (set_latency == 80) ? 16 : set_latency + 1;
          5: set_zs = !set_zs;
          default: set_pre = (set_pre == 0) ? set_window - 1 : 0;
        endcase
      end
      run_cycles(random_range(50, 150));
      accepts_on = 1'b0;
      stall      = 1'b0;
      run_cycles(random_range(200, 2000));
      gap_left   = 0;
      accepts_on = 1'b1;
    end
    gap_mean          = 400;
    gap_min           = 1;
    short_gap_percent = 10;
    tp_percent        = 5;
    ecr_percent       = 2;
    drain(200000);

    // a stall of more than 128 crossings while accepts keep coming
    $display("[%0d] long stall", cycle);
    set_window  = 7;
    set_pre     = 3;
    set_latency = 80;
    set_zs      = 1'b0;
    gap_mean    = 120;
    accepts_on  = 1'b1;
    stall_for(3500);
    gap_mean = 300;
    run_cycles(4000);
    drain(200000);

    // busy levels from a commit
    $display("[%0d] busy levels", cycle);
    accepts_on = 1'b1;
    set_window = 3;
    set_pre    = 1;
    set_zs     = 1'b1;
    commit_busy(BEATS_PER_WORD * 4 * GROUPS * 3, 3);
    for (int block = 0; block < 4; block++) begin
      gap_mean = 80;
      run_cycles(1500);
      stall_for(random_range(1500, 2500));
    end
    commit_busy(LEVEL_DEFAULT, QUEUE_LEVEL_DEFAULT);
    drain(200000);

    // resets in mid-traffic, each followed by an accept in the first cycle
    for (int r = 0; r < 4; r++) begin
      $display("[%0d] reset in traffic", cycle);
      random_settings();
      accepts_on    = 1'b1;
      gap_mean      = 80;
      ready_percent = 60;
      run_cycles(random_range(2200, 5000));
      accepts_on = 1'b0;
      pulse_reset(random_range(1, 6));
      accepts_on = 1'b1;
      gap_left   = 0;
      gap_mean   = 300;
      run_cycles(random_range(2500, 4000));
    end
    drain(200000);

    // A full derandomizer with valid accepts waiting: each copy must wait
    // for the words of a whole event, not only for a descriptor slot.
    $display("[%0d] full derandomizer", cycle);
    for (int round = 0; round < 3; round++) begin
      set_window        = 7;
      set_pre           = round;
      set_latency       = 16;
      set_zs            = (round == 1);
      tp_percent        = 0;
      ecr_percent       = 0;
      short_gap_percent = 0;
      gap_mean          = 30;
      gap_min           = 20;
      accepts_on        = 1'b1;
      stall_for(700);
      ready_percent = 100;
      run_cycles(1500);
      accepts_on = 1'b0;
      drain(200000);
    end

    // A stall longer than the 4096 crossings of the index: accepts wait in
    // the queue behind a full derandomizer until their 12-bit age has
    // wrapped. The first of the spaced accepts reaches the copy engine about
    // 4099 crossings after its window, where the wrapped age looks young.
    $display("[%0d] stall past the index wrap", cycle);
    set_window  = 7;
    set_pre     = 6;
    set_latency = 80;
    set_zs      = 1'b0;
    stall       = 1'b1;
    gap_mean    = 20;
    gap_min     = 20;
    gap_left    = 0;
    accepts_on  = 1'b1;
    run_cycles(17 * 20 + 5);
    gap_mean = 150;
    gap_min  = 150;
    gap_left = 0;
    run_cycles(1);
    wrap_start = cycle;
    run_cycles(12 * 150 - 10);
    accepts_on = 1'b0;
    run_cycles(int'(wrap_start + 60200 - cycle));
    stall = 1'b0;
    drain(400000);

    // One run up to its count limit and into a second run. Spaced accepts
    // first fill the descriptors and the queue, so that the fast ones all
    // meet a full queue.
    $display("[%0d] run count limit", cycle);
    set_window  = 1;
    set_pre     = 0;
    set_latency = 16;
    stall       = 1'b1;
    gap_mean    = 40;
    gap_min     = 40;
    gap_left    = 0;
    accepts_on  = 1'b1;
    run_cycles((16 + QUEUE_DEPTH + 1) * 40 + 20);
    gap_mean = 1;
    gap_min  = 1;
    gap_left = 0;
    run_cycles(65535 + 200);
    accepts_on = 1'b0;
    stall      = 1'b0;
    drain(1000000);
    short_gap_percent = 10;
    tp_percent        = 5;
    ecr_percent       = 2;

    // throughput at the target load
    $display("[%0d] target load", cycle);
    set_window        = 5;
    set_pre           = 2;
    set_latency       = 80;
    set_zs            = 1'b0;
    tp_percent        = 0;
    ecr_percent       = 0;
    gap_mean          = 600;
    gap_min           = 45;
    short_gap_percent = 0;
    ready_percent     = 80;
    measure           = 1'b1;
    copy_count        = 0;
    copy_cycles_sum   = 0;
    copy_cycles_max   = 0;
    accepts_on        = 1'b1;
    run_cycles(NUM_SLICES >= 16 ? 40000 : 20000);
    drain(200000);
    measure = 1'b0;

    // Compressed events, on smooth data from here on. Random blocks mix the
    // two forms, and the port runs slow in some, so the packer holds the
    // record stage.
    $display("[%0d] compressed events", cycle);
    smooth_start      = gen_abs + 1;
    tp_percent        = 5;
    ecr_percent       = 2;
    gap_min           = 1;
    short_gap_percent = 10;
    accepts_on        = 1'b1;
    for (int block = 0; block < 10; block++) begin
      random_settings();
      set_compress  = (block % 4 != 3);
      gap_mean      = random_range(100, 500);
      ready_percent = random_range(20, 100);
      // One-crossing windows over a long block with the port ready, so that
      // many central crossings fall in a quiet stretch and zero suppression
      // leaves no record.
      if (block == 5) begin
        set_window    = 1;
        set_pre       = 0;
        set_zs        = 1'b1;
        gap_mean      = 50;
        ready_percent = 100;
      end else if (block == 7) begin
        set_window    = 7;
        set_zs        = 1'b1;
        gap_mean      = 100;
        ready_percent = 100;
      end else if (block == 8) begin
        set_window    = 1;
        set_pre       = 0;
        set_zs        = 1'b0;
        ready_percent = 100;
      end else if (block == 9) begin
        set_window    = 7;
        set_zs        = 1'b0;
        ready_percent = 15;
      end
      run_cycles((block == 5) ? 6000 : random_range(1500, 3000));
      if (random_range(0, 2) == 0) stall_for(random_range(50, 1500));
    end
    drain(200000);

    // Lone compressed events with the port ready, timed against the bound
    $display("[%0d] lone compressed events", cycle);
    for (int lone = 0; lone < 3; lone++) begin
      random_settings();
      set_window   = (lone == 0) ? 1 : (lone == 1) ? 3 : 7;
      set_pre      = 0;
      set_zs       = 1'b0;
      set_compress = 1'b1;
      gap_left     = 0;
      accepts_on   = 1'b1;
      run_cycles(1);
      accepts_on = 1'b0;
      run_cycles(30);
      drain(200000);
    end

    // Overflow runs split where compression changes in a burst
    $display("[%0d] compressed overflow", cycle);
    gap_left   = 0;
    accepts_on = 1'b1;
    for (int burst = 0; burst < 2; burst++) begin
      random_settings();
      set_compress      = (burst == 0);
      stall             = 1'b1;
      gap_mean          = 3;
      short_gap_percent = 50;
      tp_percent        = 0;
      ecr_percent       = 0;
      run_cycles(random_range(150, 250));
      set_compress = !set_compress;
      run_cycles(random_range(100, 200));
      accepts_on = 1'b0;
      stall      = 1'b0;
      run_cycles(random_range(200, 2000));
      gap_left   = 0;
      accepts_on = 1'b1;
    end
    gap_mean          = 400;
    short_gap_percent = 10;
    drain(200000);
    set_compress = 1'b0;

    $display(
        "events: %0d with data (%0d zero-suppressed), %0d data lost (%0d at the age boundary), %0d overflow in %0d runs, %0d accepts lost",
        count_data, count_zs_events, count_data_lost, count_either, count_overflow, count_runs,
        count_accept_lost);
    $display(
        "%0d data-lost events from an accept in the first cycle after reset, %0d events with accept lost, %0d runs of 65535",
        count_first_cycle_lost, count_lost_flag, count_long_runs);
    $display("busy checked in %0d cycles: %0d busy by fill, %0d busy by queue, %0d not busy",
             count_busy_checks, count_busy_fill, count_busy_queue, count_idle);
    $display(
        "sets of events with data: %0d/%0d/%0d/%0d, %0d zero-suppressed with no channel passing, %0d data lost past a set ring rewrite",
        count_set[0], count_set[1], count_set[2], count_set[3], count_zs_none,
        count_ring_overwritten);
    $display(
        "modes of events with data: %0d normal, %0d oversampled, %0d data lost with an oversampled central crossing",
        count_mode[0], count_mode[1], count_lost_mode);
    if (copy_count != 0) begin
      $display("target load: copy %0.1f cycles mean, %0d max, decision to descriptor",
               real'(copy_cycles_sum) / copy_count, copy_cycles_max);
    end
    if (out_ready_sum != 0) begin
      $display("target load: %0d beats in %0d cycles with TREADY high, %0.3f beats per ready cycle",
               out_beats_sum, out_ready_sum, real'(out_beats_sum) / real'(out_ready_sum));
    end
    $display("target load: busy in %0d of %0d crossings, %0d overflow and %0d data-lost events",
             busy_crossings, measured_crossings, measured_overflow, measured_data_lost);

    if (count_data == 0 || count_data_lost == 0 || count_overflow == 0 || count_zs_events == 0 ||
        count_first_cycle_lost < 5 || count_lost_flag == 0 || count_long_runs == 0 || count_busy_fill == 0 ||
        count_busy_queue == 0 || count_idle == 0 || count_set[0] == 0 || count_set[1] == 0 ||
        count_set[2] == 0 || count_set[3] == 0 || count_zs_none == 0 || count_ring_overwritten == 0 ||
        count_mode[0] == 0 || count_mode[1] == 0 || count_lost_mode == 0) begin
      $error("a scenario did not happen");
      errors++;
    end
    $display(
        "compressed: %0d events with data (%0d zero-suppressed, %0d without records), %0d empty, %0d records",
        count_compressed, count_compressed_zs, count_compressed_none, count_compressed_empty,
        count_records);
    $display("options 0 to 15: %p, %0d Rice records with flag bits, %0d with the result word",
             count_option, count_option_flags, count_option_result);
    $display(
        "compressed events alone with the port ready throughout: %0d, at most %0d cycles over the bound",
        count_compressed_timed, compressed_slack_max);
    if (count_compressed_timed == 0) begin
      $error("no compressed event was timed with the port ready throughout");
      errors++;
    end
    if (count_compressed == 0 || count_compressed_zs == 0 || count_compressed_none == 0 || count_compressed_empty == 0 ||
        count_option[0] == 0 || count_option[15] == 0 || count_option_flags == 0 || count_option_result == 0) begin
      $error("a compressed scenario did not happen");
      errors++;
    end
    for (int k = 1; k <= 8; k++) begin
      if (count_option[k] == 0) begin
        $error("no compressed record with option %0d", k);
        errors++;
      end
    end
    if (measured_overflow != 0 || measured_data_lost != 0) begin
      $error("events lost at the target load");
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "FAIL eb_readout_tb: %0d errors", errors);
    end
    $display("PASS eb_readout_tb");
    $finish;
  end

  // watchdog
  initial begin
    #(2 * 3000000);
    $fatal(1, "FAIL eb_readout_tb: watchdog");
  end

endmodule
