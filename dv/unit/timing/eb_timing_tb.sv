// Directed self-checking test of eb_timing against a cycle model of the spec
`timescale 1ns / 1ps
`include "eb_defs.vh"

// The model computes in int, samples whole register words and updates its
// state with blocking assignments in clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module eb_timing_tb;

  localparam int DEFAULT_LAST = 3563;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // stimulus
  logic                 rst_n = 1'b0;
  logic                 bcr = 1'b0;
  logic                 ecr = 1'b0;
  logic                 l1a = 1'b0;
  logic                 tp_request = 1'b0;
  logic                 tp_command = 1'b0;
  logic                 commit_request = 1'b0;
  logic [         11:0] orbit_length = 12'd3563;
  logic [         11:0] tp_crossing = 12'd0;
  logic [          7:0] tp_delay = 8'd0;
  logic [         15:0] tp_count = 16'd0;
  logic [         15:0] tp_spacing = 16'd0;
  logic [          2:0] ro_window = 3'd5;
  logic [          2:0] ro_pre = 3'd2;
  logic [          6:0] ro_latency = 7'd40;
  logic                 ro_zs = 1'b0;
  logic                 ro_compress = 1'b0;
  logic [         23:0] set_limits = 24'd0;
  logic                 input_mode = 1'b0;
  logic                 bp_req_valid = 1'b0;
  logic                 bp_req_write = 1'b0;
  logic [          6:0] bp_req_addr = 7'd0;
  logic [         31:0] bp_req_wdata = 32'd0;
  logic [          3:0] bp_req_wstrb = 4'd0;

  wire                  bp_req_ready;
  wire                  bp_rsp_valid;
  wire  [         31:0] bp_rsp_rdata;
  wire  [`EB_TAG_W-1:0] tag;
  wire                  tp_fire;
  wire                  acc_valid;
  wire  [         23:0] acc_event;
  wire  [          7:0] acc_ecr;
  wire  [         11:0] acc_crossing;
  wire  [         11:0] acc_index;
  wire                  acc_test_pulse;
  wire  [          2:0] acc_window;
  wire  [          2:0] acc_pre;
  wire  [          6:0] acc_latency;
  wire                  acc_zs;
  wire                  acc_compress;
  wire  [         11:0] orbit_length_active;
  wire                  synchronized;
  wire                  commit_pending;
  wire                  commit_holdoff;
  wire                  pattern_busy;
  wire                  phase_error;
  wire                  crossing_error;
  wire  [         23:0] orbit_count;
  wire  [         23:0] event_number;
  wire  [          7:0] ecr_count;

  wire  [          3:0] phase_next;
  logic [          3:0] phase_next_before = 4'd0;
  bit                   running_before = 1'b0;
  bit                   reset_seen = 1'b0;

  eb_timing dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .bcr_strobe         (bcr),
      .ecr_strobe         (ecr),
      .l1a_strobe         (l1a),
      .tp_request         (tp_request),
      .tp_command         (tp_command),
      .commit_request     (commit_request),
      .orbit_length       (orbit_length),
      .tp_crossing        (tp_crossing),
      .tp_delay           (tp_delay),
      .tp_count           (tp_count),
      .tp_spacing         (tp_spacing),
      .ro_window          (ro_window),
      .ro_pre             (ro_pre),
      .ro_latency         (ro_latency),
      .ro_zs              (ro_zs),
      .ro_compress        (ro_compress),
      .set_limits         (set_limits),
      .input_mode         (input_mode),
      .bp_req_valid       (bp_req_valid),
      .bp_req_ready       (bp_req_ready),
      .bp_req_write       (bp_req_write),
      .bp_req_addr        (bp_req_addr),
      .bp_req_wdata       (bp_req_wdata),
      .bp_req_wstrb       (bp_req_wstrb),
      .bp_rsp_valid       (bp_rsp_valid),
      .bp_rsp_rdata       (bp_rsp_rdata),
      .tag_out            (tag),
      .phase_next         (phase_next),
      .tp_fire            (tp_fire),
      .acc_valid          (acc_valid),
      .acc_event          (acc_event),
      .acc_ecr            (acc_ecr),
      .acc_crossing       (acc_crossing),
      .acc_index          (acc_index),
      .acc_test_pulse     (acc_test_pulse),
      .acc_window         (acc_window),
      .acc_pre            (acc_pre),
      .acc_latency        (acc_latency),
      .acc_zs             (acc_zs),
      .acc_compress       (acc_compress),
      .orbit_length_active(orbit_length_active),
      .synchronized       (synchronized),
      .commit_pending     (commit_pending),
      .commit_holdoff     (commit_holdoff),
      .pattern_busy       (pattern_busy),
      .phase_error        (phase_error),
      .crossing_error     (crossing_error),
      .orbit_count        (orbit_count),
      .event_number       (event_number),
      .ecr_count          (ecr_count)
  );

  // ---------------------------------------------------------------------
  // cycle model of the timing reference
  // ---------------------------------------------------------------------
  typedef struct {
    int ev;
    int ecr;
    int crossing;
    int index;
    bit tp;
    int window;
    int pre;
    int latency;
    bit zs;
    int cycle;
  } accept_t;

  int               m_phase;
  int               m_crossing;
  int               m_index;
  int               m_orbit_count;
  int               m_last;
  int               m_cycle;
  bit               m_sync;
  bit               m_commit;
  bit               m_pending;
  int               m_holdoff;
  int               m_commit_cycle;
  bit               m_phase_error;
  bit               m_crossing_error;
  bit               m_restart;
  // train position, set map and settled positions
  int               m_position;
  int               m_set;
  bit               m_settled;
  bit               m_sets_on;
  logic    [  23:0] m_limits;
  bit               m_mode;
  bit               m_oversampled;
  bit               m_written;
  int               m_disruption;
  bit      [4095:0] m_active;
  bit      [4095:0] m_shadow;
  int               m_window;
  int               m_pre;
  int               m_latency;
  bit               m_zs;
  int               m_event;
  int               m_ecr;
  accept_t          expected_q         [$];

  // test-pulse expectations set by the test
  int               tp_x = -1;
  int               tp_delay_model = 0;
  int               tp_accept_at       [$];
  int               m_abs;
  int               tp_orbits          [$];

  int               errors;
  bit               checking = 1'b1;
  int               commits_seen;
  int               accepts_seen;
  int               test_pulse_accepts;
  int               empty_cycles;
  int               fires_seen;
  int               renumber_bcr;
  int               renumber_length;

  // what the position cases reached
  localparam int REASON_RESET = 0;
  localparam int REASON_REALIGN = 1;
  localparam int REASON_LENGTH = 2;
  localparam int REASON_PATTERN = 3;
  int set_crossings         [4];
  int settled_after         [4];
  int saturated_crossings;
  int wrapped_trains;
  int restart_limits;
  int restart_pattern;
  int mode_sets;
  int mode_clears;
  int oversampled_crossings;
  int quiet_pattern_commits;
  int quiet_limits_commits;
  int first_bcr_from_ram;
  bit write_taken = 1'b0;

  // set of a position under a set map, as the spec words it
  function automatic int set_of(int position, logic [23:0] limits);
    if (position >= 1 && position <= limits[7:0]) return 1;
    if (position >= 1 && position <= limits[15:8]) return 2;
    if (position >= 1 && position <= limits[23:16]) return 3;
    return 0;
  endfunction

  function automatic int clamp_last(int value);
    return (value < 31) ? 31 : value;
  endfunction

  function automatic bit tp_orbit(int orbit);
    foreach (tp_orbits[i]) if (tp_orbits[i] == orbit) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit tp_crossing_now();
    return (m_crossing == tp_x) && tp_orbit(m_orbit_count);
  endfunction

  task automatic model_reset();
    m_phase = 0;
    m_crossing = 0;
    m_index = 0;
    m_abs = 0;
    tp_accept_at.delete();
    m_orbit_count = 0;
    m_last = DEFAULT_LAST;
    m_cycle = 0;
    m_sync = 0;
    m_commit = 0;
    m_pending = 0;
    m_holdoff = 0;
    m_commit_cycle = -100000;
    m_phase_error = 0;
    m_crossing_error = 0;
    m_restart = 0;
    // the crossing before the first counts as empty, and the first one
    // reads as filled while the pattern clear runs
    m_position = 1;
    m_set = 0;
    m_settled = 0;
    m_sets_on = 0;
    m_limits = '0;
    m_mode = 0;
    m_oversampled = 0;
    m_written = 0;
    m_disruption = REASON_RESET;
    m_active = '0;
    m_shadow = '0;
    m_window = 5;
    m_pre = 2;
    m_latency = 40;
    m_zs = 0;
    m_event = 0;
    m_ecr = 0;
    expected_q.delete();
  endtask

  function automatic accept_t stamp(bit test_pulse);
    accept_t a;
    a.ev = m_event;
    a.ecr = m_ecr;
    a.crossing = m_crossing;
    a.index = m_index;
    a.tp = test_pulse;
    a.window = m_window;
    a.pre = m_pre;
    a.latency = m_latency;
    a.zs = m_zs;
    a.cycle = m_cycle;
    return a;
  endfunction

  task automatic model_step();
    bit first, later, last_phase, at_orbit_end, start, to_zero, want, busy, commit, internal;
    bit realign, length_change;
    bit pattern_commit, limits_change, ending_settles, settled_before, empty_now, from_ram;
    int since_commit;

    // a first BCR in phase 0 of a crossing 0 reached by the count itself
    from_ram = bcr && !m_sync && m_phase == 0 && m_crossing == 0 && m_cycle > 256;

    // accepts: ECR first, then external, then internal
    // every expected pulse schedules its accept delay crossings later
    if (m_phase == 0 && tp_crossing_now()) tp_accept_at.push_back(m_abs + tp_delay_model);
    internal = 0;
    if (m_phase == 0) begin
      foreach (tp_accept_at[i]) begin
        if (tp_accept_at[i] == m_abs) internal = 1;
      end
    end
    if (ecr) begin
      m_event = 0;
      m_ecr   = (m_ecr + 1) % 256;
    end
    if (l1a) begin
      expected_q.push_back(stamp(1'b0));
      m_event = (m_event + 1) % (1 << 24);
    end
    if (internal) begin
      expected_q.push_back(stamp(1'b1));
      m_event = (m_event + 1) % (1 << 24);
    end

    // BCR rules
    first = bcr && !m_sync;
    later = bcr && m_sync;
    last_phase = (m_phase == 14);
    at_orbit_end = (m_crossing >= m_last);
    start = first || last_phase;
    to_zero = first || (last_phase && (later || at_orbit_end));
    m_phase_error = later && !last_phase;
    m_crossing_error = later && last_phase && !at_orbit_end;

    // commit: the clear runs for 256 cycles after reset, the copy-back for
    // about 256 after a swap; tests keep boundaries clear of the copy's end
    want = m_pending || commit_request;
    since_commit = m_cycle - m_commit_cycle;
    busy = (m_cycle < 256) || (since_commit < 256) || (m_holdoff > 0);
    if (to_zero && want && !busy && since_commit < 300) begin
      $display("ERROR: test places a boundary at the end of the pattern copy (cycle %0d)", m_cycle);
      errors++;
    end
    commit = to_zero && want && !busy;
    m_pending = want && !commit;

    // Crossing numbers restart at a BCR that moves the count (the first one
    // unless it falls on the natural boundary, or one with a crossing error)
    // and at a commit that changes the orbit length. The tag of that crossing
    // carries the restart in every phase.
    realign = (first && !(last_phase && at_orbit_end)) || m_crossing_error;
    length_change = commit && (clamp_last(orbit_length) != m_last);

    if (m_holdoff > 0) m_holdoff--;

    if (start) begin
      m_phase = 0;
      m_crossing = to_zero ? 0 : m_crossing + 1;
      m_index = (m_index + 1) % 4096;
      m_abs++;
      m_commit = commit;
      if (realign) renumber_bcr++;
      if (length_change) renumber_length++;
    end else begin
      m_phase++;
    end
    if (to_zero) m_orbit_count++;
    if (first) m_sync = 1;

    if (commit) begin
      m_active = m_shadow;
      m_last = clamp_last(orbit_length);
      m_window = (ro_window == 0) ? 1 : ro_window;
      m_pre = (ro_pre > m_window - 1) ? m_window - 1 : ro_pre;
      m_latency = (ro_latency < 16) ? 16 : (ro_latency > 80) ? 80 : ro_latency;
      m_zs = ro_zs;
      m_holdoff = 128;
      m_commit_cycle = m_cycle + 1;
      commits_seen++;
    end

    // Position and set of the crossing that starts, from the position of
    // the crossing that ends. The pattern and limits committed at this
    // start already hold for it.
    pattern_commit = commit && m_written;
    if (start) begin
      ending_settles = (m_position == 0) || (m_position == 255);
      if (from_ram) first_bcr_from_ram++;
      limits_change = commit && (set_limits != m_limits);
      if (commit) m_limits = set_limits;
      if (commit && (input_mode != m_mode)) begin
        if (input_mode) mode_sets++;
        else mode_clears++;
      end
      if (commit) m_mode = input_mode;
      m_oversampled = m_mode;
      if (m_oversampled) oversampled_crossings++;
      empty_now = m_active[m_crossing];
      if (!empty_now && m_crossing == 0 && m_position > 0) wrapped_trains++;
      m_position = empty_now ? 0 : ((m_position >= 255) ? 255 : m_position + 1);
      m_set = set_of(m_position, m_limits);
      m_sets_on = (m_limits != 0);
      m_restart = to_zero && (realign || length_change || limits_change ||
                              (pattern_commit && m_sets_on));
      if (limits_change) restart_limits++;
      if (pattern_commit && m_sets_on && !limits_change) restart_pattern++;
      if (pattern_commit && !m_sets_on) quiet_pattern_commits++;
      if (commit && !limits_change && m_sets_on && !pattern_commit) quiet_limits_commits++;

      // settled once a crossing of position 0 or 255 started since the last
      // disruption, the disruption crossing included
      settled_before = m_settled;
      if (to_zero && (realign || length_change || pattern_commit)) begin
        m_settled = 0;
        m_disruption = realign ? REASON_REALIGN : length_change ? REASON_LENGTH : REASON_PATTERN;
      end else if (ending_settles) begin
        m_settled = 1;
        if (!settled_before) settled_after[m_disruption]++;
      end
      set_crossings[m_set]++;
      if (m_position == 255) saturated_crossings++;
    end
    m_written = (m_written && !commit) || write_taken;
    m_cycle++;
  endtask

  always @(posedge clk) begin
    if (!rst_n) model_reset();
    else model_step();
  end

  // ---------------------------------------------------------------------
  // comparison, every cycle
  // ---------------------------------------------------------------------
  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 30)
        $display("ERROR cycle %0d (x %0d p %0d): %s", m_cycle, m_crossing, m_phase, what);
      if (errors == 1)
        $display(
            "  orbit_length_active %0d model %0d shadow %0d",
            orbit_length_active,
            m_last,
            orbit_length
        );
    end
  endtask

  // checks run half way into the low clock phase, after the stimulus of the cycle
  always @(negedge clk) begin
    #0.5;
    if (checking) begin
      // The registered outputs show reset values from the cycle after the
      // first reset cycle on.
      if (!rst_n) begin
        check(tag[`EB_TAG_VALID] == 1'b0, "tag valid during reset");
      end
      if (reset_seen && !running_before) begin
        check(tp_fire == 1'b0, "tp_fire after reset");
        check(acc_valid == 1'b0, "accept after reset");
        check(bp_req_ready == 1'b0, "pattern ready after reset");
      end
      if (rst_n) begin
        check(tag[`EB_TAG_VALID] == 1'b1, "tag valid");
        if (running_before)
          check(tag[`EB_TAG_PHASE] == phase_next_before, $sformatf(
                "phase %0d announced as %0d", tag[`EB_TAG_PHASE], phase_next_before));
        check(tag[`EB_TAG_PHASE] == m_phase, $sformatf("phase %0d", tag[`EB_TAG_PHASE]));
        check(tag[`EB_TAG_CROSSING] == m_crossing, $sformatf("crossing %0d", tag[`EB_TAG_CROSSING]
              ));
        check(tag[`EB_TAG_INDEX] == m_index, $sformatf(
              "index %0d exp %0d", tag[`EB_TAG_INDEX], m_index));
        check(tag[`EB_TAG_ORBIT_START] == (m_crossing == 0), "orbit start bit");
        check(tag[`EB_TAG_EMPTY] == m_active[m_crossing], $sformatf(
              "empty bit %0d", tag[`EB_TAG_EMPTY]));
        check(tag[`EB_TAG_COMMIT] == m_commit, "commit bit");
        if (tag[`EB_TAG_EMPTY]) empty_cycles++;
        if (tp_fire) fires_seen++;
        check(tag[`EB_TAG_TEST_PULSE] == tp_crossing_now(), "test-pulse bit");
        check(tag[`EB_TAG_SYNC] == m_sync, "sync bit");
        check(tag[`EB_TAG_RESTART] == m_restart, $sformatf(
              "restart bit %0d exp %0d", tag[`EB_TAG_RESTART], m_restart));
        check(tag[`EB_TAG_SET] == m_set, $sformatf(
              "set %0d exp %0d (position %0d, limits %h)",
              tag[`EB_TAG_SET],
              m_set,
              m_position,
              m_limits
              ));
        check(tag[`EB_TAG_SETTLED] == m_settled, $sformatf(
              "settled %0d exp %0d (position %0d)", tag[`EB_TAG_SETTLED], m_settled, m_position));
        check(tag[`EB_TAG_SETS_ON] == m_sets_on, $sformatf(
              "sets on %0d exp %0d", tag[`EB_TAG_SETS_ON], m_sets_on));
        check(tag[`EB_TAG_OVERSAMPLED] == m_oversampled, $sformatf(
              "oversampled %0d exp %0d", tag[`EB_TAG_OVERSAMPLED], m_oversampled));
        check(synchronized == m_sync, "synchronized");
        check(phase_error == m_phase_error, "phase error pulse");
        check(crossing_error == m_crossing_error, "crossing error pulse");
        check(commit_pending == m_pending, "commit pending");
        check(commit_holdoff == (m_holdoff > 0), "commit hold-off");
        check(orbit_count == m_orbit_count, $sformatf(
              "orbit count %0d exp %0d", orbit_count, m_orbit_count));
        check(event_number == m_event, "event number");
        check(ecr_count == m_ecr, "ECR count");
        check(tp_fire == (tp_crossing_now() && m_phase == 0), "tp_fire");
        if (!(m_commit && m_phase == 0))
          check(orbit_length_active == m_last, "active orbit length");
        if (m_cycle < 256) check(pattern_busy && !bp_req_ready, "pattern clear");
        if (acc_valid) begin
          if (expected_q.size() == 0) begin
            check(1'b0, "unexpected accept");
          end else begin
            accept_t a;
            a = expected_q.pop_front();
            accepts_seen++;
            if (a.tp) test_pulse_accepts++;
            check(acc_event == a.ev && acc_ecr == a.ecr, $sformatf(
                  "accept number %0d/%0d exp %0d/%0d", acc_ecr, acc_event, a.ecr, a.ev));
            check(acc_crossing == a.crossing && acc_index == a.index, $sformatf(
                  "accept crossing %0d index %0d exp %0d %0d",
                  acc_crossing,
                  acc_index,
                  a.crossing,
                  a.index
                  ));
            check(acc_test_pulse == a.tp, "accept test-pulse flag");
            check(
                acc_window == a.window && acc_pre == a.pre && acc_latency == a.latency &&
                  acc_zs == a.zs,
                $sformatf("accept settings W%0d P%0d L%0d", acc_window, acc_pre, acc_latency));
            check(m_cycle - a.cycle <= 8, "accept latency");
          end
        end
      end
    end
  end

  always @(negedge clk) begin
    #0.6;
    phase_next_before = phase_next;
    running_before = rst_n;
    // a completed bunch-pattern write handshake in this cycle
    write_taken = rst_n && bp_req_valid && bp_req_ready && bp_req_write;
    if (!rst_n) reset_seen = 1'b1;
  end

  // accepts seen while a directed case captures them, for checks written
  // out from the spec rather than taken from the model
  typedef struct {
    int ev;
    int ecr;
    bit tp;
  } seen_t;

  seen_t seen_q[$];
  bit    capture = 1'b0;

  always @(negedge clk) begin
    #0.5;
    if (capture && rst_n && acc_valid) begin
      seen_t s;
      s.ev  = acc_event;
      s.ecr = acc_ecr;
      s.tp  = acc_test_pulse;
      seen_q.push_back(s);
    end
  end

  // ---------------------------------------------------------------------
  // stimulus helpers, all acting at the falling edge of the cycle they name
  // ---------------------------------------------------------------------
  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // always moves at least one cycle
  task automatic wait_state(int crossing, int phase);
    int guard = 0;
    do begin
      @(negedge clk);
      guard++;
      if (guard > 200000) $fatal(1, "timeout waiting for crossing %0d phase %0d", crossing, phase);
    end while (!(m_crossing == crossing && m_phase == phase));
  endtask

  task automatic strobe(bit b, bit e, bit l, bit t, bit c);
    bcr = b;
    ecr = e;
    l1a = l;
    tp_request = t;
    commit_request = c;
    @(negedge clk);
    bcr = 0;
    ecr = 0;
    l1a = 0;
    tp_request = 0;
    commit_request = 0;
  endtask

  task automatic do_reset(int n);
    @(negedge clk);
    rst_n = 0;
    cycles(n);
    rst_n = 1;
  endtask

  // commit at the next boundary, returns in the first cycle of the commit crossing
  task automatic commit_and_wait();
    int seen_before;
    seen_before = commits_seen;
    strobe(0, 0, 0, 0, 1);
    while (commits_seen == seen_before) @(negedge clk);
  endtask

  int rsp_data;

  task automatic bp_access(bit write, int addr, logic [31:0] data, logic [3:0] strb,
                           output int accept_cycle);
    bp_req_valid = 1;
    bp_req_write = write;
    bp_req_addr  = addr[6:0];
    bp_req_wdata = data;
    bp_req_wstrb = strb;
    while (!bp_req_ready) @(negedge clk);
    accept_cycle = m_cycle;
    if (write) begin
      for (int b = 0; b < 4; b++) begin
        if (strb[b]) m_shadow[addr*32+b*8+:8] = data[b*8+:8];
      end
    end else begin
      rsp_data = m_shadow[addr*32+:32];
    end
    @(negedge clk);
    bp_req_valid = 0;
    while (!bp_rsp_valid) @(negedge clk);
    if (!write)
      check(bp_rsp_rdata == rsp_data[31:0], $sformatf(
            "pattern read word %0d: %h exp %h", addr, bp_rsp_rdata, rsp_data));
  endtask

  task automatic bp_write(int addr, logic [31:0] data, logic [3:0] strb);
    int c;
    bp_access(1, addr, data, strb, c);
  endtask

  task automatic bp_read(int addr);
    int c;
    bp_access(0, addr, 32'd0, 4'd0, c);
  endtask

  // ---------------------------------------------------------------------
  // coefficient-set helpers
  // ---------------------------------------------------------------------
  function automatic logic [23:0] random_limits();
    logic [7:0] l1, l2, l3;
    case ($urandom_range(
        0, 6
    ))
      0: return 24'd0;
      1: begin
        l1 = 8'($urandom_range(1, 255));
        return {l1, l1, l1};
      end
      2: begin
        l1 = 8'($urandom_range(1, 20));
        l2 = 8'(l1 + $urandom_range(0, 20));
        l3 = 8'(l2 + $urandom_range(0, 60));
        return {l3, l2, l1};
      end
      3: return {8'($urandom_range(0, 60)), 8'($urandom_range(0, 60)), 8'($urandom_range(0, 60))};
      4: return {8'd255, 8'($urandom_range(0, 30)), 8'($urandom_range(0, 30))};
      5: return {8'($urandom_range(0, 1) * $urandom_range(1, 40)), 8'($urandom_range(0, 40)), 8'd0};
      default: return 24'($urandom());
    endcase
  endfunction

  function automatic int random_last();
    return ($urandom_range(0, 1) == 1) ? $urandom_range(31, 200) : $urandom_range(256, 700);
  endfunction

  // Writes a pattern for crossings 0 to last, one bit per crossing, 1 for
  // empty. Some words go in with partial strobes.
  task automatic write_pattern(int last, int style);
    bit [4095:0] bits;
    int x, run;
    logic [3:0] strb;
    bits = '0;
    case (style)
      // trains of 1 to 40 with gaps of 1 to 4
      0: begin
        x = $urandom_range(0, 5);
        while (x <= last) begin
          run = $urandom_range(1, 4);
          for (int k = 0; k < run && x <= last; k++) bits[x++] = 1'b1;
          x += $urandom_range(1, 40);
        end
      end
      // one train through crossing 0
      1: begin
        for (int k = 0; k <= last; k++) bits[k] = 1'b1;
        run = $urandom_range(1, 30);
        for (int k = 0; k < run && k <= last; k++) bits[k] = 1'b0;
        run = $urandom_range(1, 30);
        for (int k = 0; k < run; k++) bits[last-k] = 1'b0;
      end
      // long trains: two gaps in the orbit
      2: begin
        bits[$urandom_range(0, last)] = 1'b1;
        bits[$urandom_range(0, last)] = 1'b1;
      end
      3: bits = '0;
      4: for (int k = 0; k <= last; k++) bits[k] = 1'b1;
      default: for (int k = 0; k <= last; k++) bits[k] = 1'($urandom_range(0, 1));
    endcase
    for (int w = 0; w <= last / 32; w++) begin
      strb = ($urandom_range(0, 7) == 0) ? 4'($urandom_range(1, 15)) : 4'hF;
      bp_write(w, bits[w*32+:32], strb);
    end
  endtask

  // a write that changes nothing still makes the next commit a pattern commit
  task automatic touch_pattern();
    int w;
    w = $urandom_range(0, m_last / 32);
    if ($urandom_range(0, 1) == 1) bp_write(w, 32'hFFFF_FFFF, 4'h0);
    else bp_write(w, m_shadow[w*32+:32], 4'hF);
  endtask

  task automatic wait_crossings(int n);
    repeat (n * 15) @(negedge clk);
  endtask

  // a crossing somewhere in the orbit, never the last one
  task automatic wait_inside_orbit(int phase);
    wait_state($urandom_range(0, m_last - 1), phase);
  endtask

  // Reset, then set up a short orbit with the first BCR. The BCR comes
  // after the pattern clear, so the commit waits for it.
  task automatic reset_and_start(int cycles_low);
    do_reset(cycles_low);
    orbit_length = 12'(random_last());
    set_limits   = random_limits();
    input_mode   = 1'($urandom_range(0, 1));
    cycles($urandom_range(0, 40));
    strobe(0, 0, 0, 0, 1);
    if ($urandom_range(0, 2) == 0) cycles(260 + $urandom_range(4000, 5000));
    else cycles(260 + $urandom_range(0, 600));
    strobe(1, 0, 0, 0, 0);
    check(tag[`EB_TAG_COMMIT] == 1'b1, "commit at the first BCR");
  endtask

  // ---------------------------------------------------------------------
  // tests
  // ---------------------------------------------------------------------
  int t0;
  int idx;
  int count;
  int accept_cycle;
  int ecr_before;
  int example_sets [9] = '{0, 1, 1, 2, 2, 2, 0, 0, 0};

  initial begin
    model_reset();
    do_reset(4);

    // first cycle after reset: phase 0, crossing 0, index 0
    check(tag[`EB_TAG_PHASE] == 0 && tag[`EB_TAG_CROSSING] == 0 && tag[`EB_TAG_INDEX] == 0,
          "first cycle after reset");
    // the pattern clear holds requests off for 256 cycles
    count = 0;
    while (!bp_req_ready) begin
      count++;
      @(negedge clk);
    end
    check(count == 256, $sformatf("pattern clear took %0d cycles", count));

    // BCR rules: first BCR cuts crossing 3 at phase 7
    wait_state(3, 7);
    idx = m_index;
    strobe(1, 0, 0, 0, 0);
    check(m_crossing == 0 && m_phase == 0 && m_index == idx + 1 && m_sync, "first BCR");
    check(tag[`EB_TAG_CROSSING] == 0 && tag[`EB_TAG_INDEX] == idx + 1 && synchronized,
          "first BCR tag");

    // a later BCR in the wrong phase only flags
    wait_state(2, 5);
    strobe(1, 0, 0, 0, 0);
    check(phase_error == 1 && tag[`EB_TAG_PHASE] == 6 && tag[`EB_TAG_CROSSING] == 2,
          "wrong-phase BCR");

    // a BCR in phase 14 at the wrong crossing realigns
    wait_state(100, 14);
    strobe(1, 0, 0, 0, 0);
    check(crossing_error == 1 && tag[`EB_TAG_CROSSING] == 0 && tag[`EB_TAG_PHASE] == 0,
          "realigning BCR");

    // a BCR at the natural boundary changes nothing
    wait_state(DEFAULT_LAST, 14);
    strobe(1, 0, 0, 0, 0);
    check(!crossing_error && !phase_error && tag[`EB_TAG_CROSSING] == 0, "BCR on time");

    // accepts: ECR with an accept, two accepts in one crossing, accept in a BCR cycle
    wait_state(19, 5);
    strobe(0, 0, 1, 0, 0);
    strobe(0, 0, 1, 0, 0);
    wait_state(20, 3);
    strobe(0, 1, 1, 0, 0);
    check(event_number == 1 && ecr_count == 1, "ECR with an accept");
    wait_state(21, 2);
    strobe(0, 0, 1, 0, 0);
    wait_state(21, 9);
    strobe(0, 0, 1, 0, 0);
    strobe(0, 0, 1, 0, 0);
    wait_state(22, 14);
    strobe(1, 0, 1, 0, 0);
    cycles(10);
    check(expected_q.size() == 0, "accepts delivered");

    // commit on a request in the last cycle of the orbit
    ro_window = 3'd0;
    ro_pre = 3'd6;
    ro_latency = 7'd100;
    ro_zs = 1'b1;
    wait_state(DEFAULT_LAST, 14);
    strobe(0, 0, 1, 0, 1);
    check(tag[`EB_TAG_COMMIT] && tag[`EB_TAG_CROSSING] == 0 && commit_holdoff && !commit_pending,
          "commit at the next boundary");
    t0 = m_cycle - 1;
    count = 0;
    while (commit_holdoff) begin
      count++;
      @(negedge clk);
    end
    check(count == 128, $sformatf("hold-off lasted %0d cycles", count));
    wait_state(5, 0);
    strobe(0, 0, 1, 0, 0);
    cycles(4);

    // latency clamp below, pre above window
    ro_window = 3'd2;
    ro_pre = 3'd7;
    ro_latency = 7'd3;
    ro_zs = 1'b0;
    wait_state(3000, 0);
    commit_and_wait();
    strobe(0, 0, 1, 0, 0);
    ro_window = 3'd7;
    ro_pre = 3'd6;
    ro_latency = 7'd80;

    // short orbits: 40 crossings, then a value below 31
    orbit_length = 12'd39;
    wait_state(1000, 0);
    commit_and_wait();
    t0 = m_cycle;
    wait_state(39, 14);
    cycles(1);
    check(tag[`EB_TAG_CROSSING] == 0 && m_cycle - t0 == 600, "40-crossing orbit");
    orbit_length = 12'd5;
    wait_state(20, 0);
    commit_and_wait();
    t0 = m_cycle;
    wait_state(31, 14);
    cycles(1);
    check(tag[`EB_TAG_CROSSING] == 0 && m_cycle - t0 == 480 && orbit_length_active == 31,
          "orbit length below 31");

    // test pulses: three pulses two orbits apart, delay 4, at crossing 10
    tp_crossing = 12'd10;
    tp_delay = 8'd4;
    tp_count = 16'd3;
    tp_spacing = 16'd2;
    wait_state(20, 0);
    commit_and_wait();
    tp_x = 10;
    tp_delay_model = 4;
    tp_orbits = '{m_orbit_count + 1, m_orbit_count + 3, m_orbit_count + 5};
    wait_state(11, 0);
    strobe(0, 0, 0, 1, 0);
    // a request while the sequence runs is ignored
    wait_state(5, 0);
    tp_command = 1;
    cycles(1);
    tp_command = 0;
    // external and internal accept in one cycle
    wait_state(14, 0);
    strobe(0, 0, 1, 0, 0);
    repeat (6) wait_state(0, 0);
    cycles(1);
    check(expected_q.size() == 0, "test-pulse accepts delivered");

    // count and spacing 0 act as 1, delay 0 puts the accept on the pulse
    tp_count = 16'd0;
    tp_spacing = 16'd0;
    tp_delay = 8'd0;
    tp_crossing = 12'd0;
    wait_state(20, 0);
    commit_and_wait();
    tp_x = 0;
    tp_delay_model = 0;
    tp_orbits = '{m_orbit_count + 1};
    cycles(1);
    strobe(0, 0, 0, 1, 0);
    repeat (3) wait_state(0, 1);

    // a delay longer than the pulse spacing keeps three accepts in flight
    tp_count = 16'd3;
    tp_spacing = 16'd1;
    tp_delay = 8'd200;
    tp_crossing = 12'd7;
    wait_state(20, 0);
    commit_and_wait();
    tp_x = 7;
    tp_delay_model = 200;
    tp_orbits = '{m_orbit_count, m_orbit_count + 1, m_orbit_count + 2};
    cycles(1);
    strobe(0, 0, 0, 1, 0);
    repeat (10) wait_state(0, 1);
    check(expected_q.size() == 0 && test_pulse_accepts == 7, "long-delay test-pulse accepts");
    tp_orbits.delete();

    // ECR in the cycle of an internal accept, once alone and once with an
    // L1A: the ECR acts first, the external accept is numbered before the
    // internal one, both carry the new ECR count
    tp_crossing = 12'd10;
    tp_delay = 8'd4;
    tp_count = 16'd2;
    tp_spacing = 16'd1;
    wait_state(20, 0);
    commit_and_wait();
    tp_x = 10;
    tp_delay_model = 4;
    tp_orbits = '{m_orbit_count + 1, m_orbit_count + 2};
    wait_state(11, 0);
    strobe(0, 0, 0, 1, 0);
    for (int k = 0; k < 2; k++) begin
      wait_state(10, 0);
      check(tp_fire, "test pulse before the ECR case");
      // the internal accept is due at phase 0 of crossing 14
      wait_state(14, 0);
      ecr_before = ecr_count;
      seen_q.delete();
      capture = 1'b1;
      strobe(0, 1, k[0], 0, 0);
      cycles(10);
      capture = 1'b0;
      check(seen_q.size() == k + 1, $sformatf("ECR case %0d: %0d accepts", k, seen_q.size()));
      foreach (seen_q[i]) begin
        // with an L1A the external accept comes first as event 0
        check(
            seen_q[i].ev == i && seen_q[i].ecr == (ecr_before + 1) % 256 &&
              seen_q[i].tp == (i == k),
            $sformatf(
            "ECR case %0d accept %0d: %0d/%0d tp %0d exp %0d/%0d tp %0d",
            k,
            i,
            seen_q[i].ecr,
            seen_q[i].ev,
            seen_q[i].tp,
            (ecr_before + 1) % 256,
            i,
            i == k
            ));
      end
    end
    cycles(5);
    check(expected_q.size() == 0, "ECR with internal accept delivered");
    tp_orbits.delete();

    // Test-pulse settings committed while the sequencer is armed hold for
    // requests and pulses from the commit crossing B on. The decision for B
    // is taken in the cycle before T0(B), where the commit is decided.
    tp_crossing = 12'd0;
    tp_delay = 8'd20;
    tp_count = 16'd1;
    tp_spacing = 16'd0;
    wait_state(20, 0);
    commit_and_wait();

    // armed for crossing 0, crossing 4 committed: the pulse moves to B + 4
    wait_state(20, 0);
    tp_command = 1;
    cycles(1);
    tp_command = 0;
    tp_crossing = 12'd4;
    tp_x = 4;
    tp_delay_model = 20;
    tp_orbits = '{m_orbit_count + 1};
    commit_and_wait();
    check(!tp_fire && !tag[`EB_TAG_TEST_PULSE],
          "armed for crossing 0, crossing 4 committed at B: pulse at B");
    wait_state(4, 0);
    check(tp_fire && tag[`EB_TAG_TEST_PULSE],
          "armed for crossing 0, crossing 4 committed at B: no pulse at B + 4");
    wait_state(0, 1);
    check(expected_q.size() == 0, "accept of the pulse at B + 4 delivered");

    // armed for crossing 4, crossing 0 with delay 0 committed: the pulse and
    // its accept fall in T0(B)
    wait_state(20, 0);
    tp_command = 1;
    cycles(1);
    tp_command = 0;
    tp_crossing = 12'd0;
    tp_delay = 8'd0;
    tp_x = 0;
    tp_delay_model = 0;
    tp_orbits = '{m_orbit_count + 1};
    commit_and_wait();
    check(tp_fire && tag[`EB_TAG_TEST_PULSE],
          "armed for crossing 4, crossing 0 committed at B: no pulse at B");
    wait_state(4, 1);
    check(!tp_fire && expected_q.size() == 0, "accept of the pulse at B delivered");

    // A request in the cycle that decides the commit starts a sequence under
    // the committed count, spacing and delay: two pulses one orbit apart,
    // each with its accept 3 crossings later.
    tp_delay   = 8'd20;
    tp_spacing = 16'd5;
    wait_state(20, 0);
    commit_and_wait();
    wait_state(20, 0);
    tp_delay   = 8'd3;
    tp_count   = 16'd2;
    tp_spacing = 16'd1;
    strobe(0, 0, 0, 0, 1);
    tp_x = 0;
    tp_delay_model = 3;
    tp_orbits = '{m_orbit_count + 1, m_orbit_count + 2};
    wait_state(31, 14);
    strobe(0, 0, 0, 1, 0);
    check(tag[`EB_TAG_COMMIT] && tp_fire, "request in the commit cycle: no pulse at B");
    seen_q.delete();
    capture = 1'b1;
    wait_state(0, 0);
    wait_state(0, 0);
    wait_state(4, 0);
    capture = 1'b0;
    check(seen_q.size() == 2 && seen_q[0].tp && seen_q[1].tp && expected_q.size() == 0, $sformatf(
          "request in the commit cycle: %0d accepts for 2 pulses", seen_q.size()));
    tp_orbits.delete();

    // bunch pattern: full and partial writes, read-back, swap at the commit
    orbit_length = 12'd3563;
    wait_state(20, 0);
    commit_and_wait();
    cycles(400);
    bp_write(0, 32'h8000_0005, 4'hF);
    bp_write(1, 32'h0000_0001, 4'hF);
    bp_write(1, 32'hA5A5_A5A5, 4'b0100);
    bp_write(3, 32'h1234_5678, 4'b1001);
    bp_write(111, 32'h0000_0F01, 4'hF);
    bp_write(110, 32'h8000_0000, 4'hF);
    bp_read(1);
    bp_read(3);
    bp_read(2);
    check(tag[`EB_TAG_EMPTY] == 1'b0, "pattern still inactive");
    commit_and_wait();
    // a write right after the commit waits for the copy-back
    t0 = m_cycle;
    bp_access(1, 2, 32'hFFFF_0000, 4'b1100, accept_cycle);
    check(accept_cycle - t0 >= 255, $sformatf(
          "write accepted %0d cycles after the commit", accept_cycle - t0));
    bp_read(0);
    bp_read(111);
    bp_read(2);
    // run across the wrap at 3564 crossings and realign once
    wait_state(3, 0);
    wait_state(0, 0);
    wait_state(40, 14);
    strobe(1, 0, 0, 0, 0);
    wait_state(3562, 0);
    wait_state(33, 0);
    commit_and_wait();

    // a commit that finds the copy running waits for the next boundary
    cycles(130);
    strobe(0, 0, 0, 0, 1);
    wait_state(10, 14);
    strobe(1, 0, 0, 0, 0);
    check(commit_pending && pattern_busy && !tag[`EB_TAG_COMMIT], "commit deferred by the copy");
    wait_state(3563, 14);
    cycles(1);
    check(tag[`EB_TAG_COMMIT] && !commit_pending, "deferred commit");

    // reset in mid-traffic and an accept in the first cycle after reset
    cycles(300);
    orbit_length = 12'd50;
    commit_and_wait();
    tp_crossing = 12'd5;
    tp_delay = 8'd3;
    tp_count = 16'd4;
    tp_spacing = 16'd1;
    wait_state(20, 0);
    commit_and_wait();
    tp_x = 5;
    tp_delay_model = 3;
    tp_orbits = '{m_orbit_count};
    cycles(1);
    strobe(0, 0, 0, 1, 0);
    wait_state(7, 3);
    l1a = 1;
    do_reset(3);
    tp_x = -1;
    orbit_length = 12'd3563;
    cycles(1);
    l1a = 0;
    cycles(300);
    bp_write(5, 32'hFFFF_FFFF, 4'hF);
    wait_state(DEFAULT_LAST, 14);
    strobe(1, 0, 0, 0, 0);
    commit_and_wait();
    wait_state(200, 0);
    wait_state(150, 3);

    // back-to-back resets of one cycle
    do_reset(1);
    l1a = 1;
    cycles(1);
    l1a = 0;
    do_reset(1);
    cycles(20);
    check(expected_q.size() == 0, "accepts after reset");

    // coefficient sets: the example of the spec, L1 2, L2 5, L3 0 with an
    // empty crossing 10 and a train of eight after it
    cycles(300);
    orbit_length = 12'd39;
    set_limits   = {8'd0, 8'd5, 8'd2};
    bp_write(0, 32'hFFF8_07FF, 4'hF);
    bp_write(1, 32'hFFFF_FFFF, 4'hF);
    strobe(0, 0, 0, 0, 1);
    cycles(5);
    strobe(1, 0, 0, 0, 0);
    check(tag[`EB_TAG_COMMIT] && tag[`EB_TAG_SETS_ON] && tag[`EB_TAG_RESTART], "limits commit");
    for (int k = 0; k < 2; k++) begin
      wait_state(10, 0);
      for (int n = 0; n < 9; n++) begin
        int first_set;
        first_set = tag[`EB_TAG_SET];
        check(first_set == example_sets[n], $sformatf(
              "spec example: crossing %0d set %0d exp %0d", 10 + n, first_set, example_sets[n]));
        repeat (14) begin
          @(negedge clk);
          check(tag[`EB_TAG_SET] == first_set, "set changed inside a crossing");
        end
        @(negedge clk);
      end
    end

    // Input mode. The commit requested in crossing 20 switches the tag at
    // crossing 0 of the next orbit and not before, a shadow change alone
    // does nothing, and a reset clears the active mode while the shadow
    // input still holds 1.
    input_mode = 1'b1;
    wait_state(20, 3);
    check(tag[`EB_TAG_OVERSAMPLED] == 1'b0, "mode before its commit");
    strobe(0, 0, 0, 0, 1);
    wait_state(39, 14);
    check(commit_pending && tag[`EB_TAG_OVERSAMPLED] == 1'b0,
          "mode in the last crossing before the commit");
    @(negedge clk);
    check(
        tag[`EB_TAG_COMMIT] && tag[`EB_TAG_CROSSING] == 12'd0 && tag[`EB_TAG_PHASE] == 4'd0 &&
            tag[`EB_TAG_OVERSAMPLED] == 1'b1,
        "mode at the commit crossing");
    input_mode = 1'b0;
    repeat (3 * 40 * 15) begin
      @(negedge clk);
      check(tag[`EB_TAG_OVERSAMPLED] == 1'b1, "mode held after the commit");
    end
    input_mode = 1'b1;
    do_reset(2);
    repeat (400) begin
      check(tag[`EB_TAG_OVERSAMPLED] == 1'b0, "mode after reset");
      @(negedge clk);
    end
    input_mode = 1'b0;

    // A first BCR in phase 0 of a crossing 0 that the count reached itself,
    // so the empty bit of the crossing it ends comes from the RAM output.
    // Crossing 0 is filled after an empty crossing 39 the first time, and
    // empty after a filled one the second, so the register that holds the
    // empty bit in the other phases would give the wrong answer.
    for (int k = 0; k < 2; k++) begin
      do_reset(2);
      cycles(300);
      orbit_length = 12'd39;
      set_limits   = {8'd3, 8'd2, 8'd1};
      bp_write(0, (k == 1) ? 32'h0000_FF01 : 32'h0000_FF00, 4'hF);
      bp_write(1, (k == 1) ? 32'h0000_0000 : 32'h0000_0080, 4'hF);
      commit_and_wait();
      check(!synchronized && tag[`EB_TAG_RESTART], "commit on the free-running count");
      wait_state(0, 0);
      wait_state(0, 0);
      strobe(1, 0, 0, 0, 0);
      wait_crossings(100);
    end

    // A first BCR that decides a commit, with a request in its own cycle.
    // The pulse at B and the sequence take the committed delay 5, count 2
    // and spacing 2 (the active ones are 0 after reset).
    do_reset(2);
    cycles(300);
    orbit_length = 12'd31;
    tp_crossing = 12'd0;
    tp_delay = 8'd5;
    tp_count = 16'd2;
    tp_spacing = 16'd2;
    strobe(0, 0, 0, 0, 1);
    cycles(7);
    tp_x = 0;
    tp_delay_model = 5;
    tp_orbits = '{m_orbit_count + 1, m_orbit_count + 3};
    strobe(1, 0, 0, 1, 0);
    check(tag[`EB_TAG_COMMIT] && tp_fire, "first BCR with a commit and a request: no pulse at B");
    count = test_pulse_accepts;
    repeat (4) wait_state(0, 0);
    wait_state(6, 0);
    check(
        expected_q.size() == 0 && test_pulse_accepts - count == 2, $sformatf(
        "first BCR with a commit and a request: %0d test-pulse accepts", test_pulse_accepts - count
        ));

    // A first BCR in T0(B) of a commit that the free-running count reached.
    // Its request waits for the committed crossing 5 of the orbit the BCR
    // starts. The BCR is also the third first BCR on the RAM's empty bit.
    tp_x = -1;
    do_reset(2);
    cycles(300);
    tp_crossing = 12'd5;
    tp_delay = 8'd2;
    tp_count = 16'd1;
    tp_spacing = 16'd0;
    commit_and_wait();
    check(tag[`EB_TAG_COMMIT] && m_phase == 0 && m_crossing == 0 && !synchronized,
          "commit on the free-running count");
    tp_x = 5;
    tp_delay_model = 2;
    tp_orbits = '{m_orbit_count + 1};
    strobe(1, 0, 0, 1, 0);
    check(!tp_fire, "first BCR in T0(B) with a request: pulse at the crossing 0 it starts");
    wait_state(5, 0);
    check(tp_fire, "first BCR in T0(B) with a request: no pulse at crossing 5");
    wait_state(8, 0);
    check(expected_q.size() == 0, "accept of the pulse after the first BCR delivered");
    tp_x = -1;
    tp_orbits.delete();

    // Random patterns, set maps, commits, realignments and resets. Every
    // cycle is checked against the model above.
    reset_and_start(2);
    for (int iteration = 0; iteration < 70; iteration++) begin
      case ($urandom_range(
          0, 10
      ))
        0, 1: begin
          set_limits = random_limits();
          input_mode = 1'($urandom_range(0, 1));
          wait_inside_orbit(3);
          commit_and_wait();
        end
        // a read of the pattern does not make a pattern commit
        2: begin
          if ($urandom_range(0, 1) == 1) set_limits = m_limits;
          if ($urandom_range(0, 1) == 1) input_mode = !input_mode;
          if ($urandom_range(0, 1) == 1) bp_read($urandom_range(0, 127));
          commit_and_wait();
        end
        3, 4: begin
          write_pattern(m_last, $urandom_range(0, 5));
          if ($urandom_range(0, 1) == 1) set_limits = random_limits();
          commit_and_wait();
        end
        5: begin
          touch_pattern();
          commit_and_wait();
        end
        6: begin
          wait_inside_orbit(14);
          strobe(1, 0, 0, 0, 0);
        end
        7: begin
          orbit_length = 12'(random_last());
          if ($urandom_range(0, 1) == 1) write_pattern(orbit_length, $urandom_range(0, 5));
          commit_and_wait();
        end
        8: begin
          wait_crossings($urandom_range(0, 600));
          reset_and_start($urandom_range(1, 3));
        end
        9: begin
          orbit_length = 12'(random_last());
          set_limits   = random_limits();
          write_pattern(orbit_length, $urandom_range(0, 5));
          commit_and_wait();
        end
        default: ;
      endcase
      wait_crossings($urandom_range(0, 3 * (m_last + 1)));
    end

    $display(
        "sets used in %0d/%0d/%0d/%0d crossings, position 255 in %0d, trains through crossing 0 %0d",
        set_crossings[0], set_crossings[1], set_crossings[2], set_crossings[3],
        saturated_crossings, wrapped_trains);
    $display("settled after reset %0d, realignment %0d, orbit length %0d, pattern commit %0d",
             settled_after[REASON_RESET], settled_after[REASON_REALIGN],
             settled_after[REASON_LENGTH], settled_after[REASON_PATTERN]);
    $display(
        "restarts by the limits %0d, by a pattern commit %0d; quiet pattern commits %0d, quiet limits commits %0d, first BCR on the RAM bit %0d",
        restart_limits, restart_pattern, quiet_pattern_commits, quiet_limits_commits,
        first_bcr_from_ram);
    check(
        set_crossings[1] > 0 && set_crossings[2] > 0 && set_crossings[3] > 0 &&
          saturated_crossings > 0 && wrapped_trains > 0,
        "position cases reached");
    foreach (settled_after[i])
    check(settled_after[i] > 0, $sformatf("settled after disruption %0d", i));
    check(
        restart_limits > 0 && restart_pattern > 0 && quiet_pattern_commits > 0 &&
          quiet_limits_commits > 0 && first_bcr_from_ram == 3,
        "set map cases reached");
    $display("input mode set by %0d commits, cleared by %0d, %0d oversampled crossings", mode_sets,
             mode_clears, oversampled_crossings);
    check(mode_sets >= 3 && mode_clears >= 3 && oversampled_crossings > 1000, "mode cases reached");

    $display("commits %0d, accepts %0d (test pulse %0d), test pulses %0d, empty cycles %0d",
             commits_seen, accepts_seen, test_pulse_accepts, fires_seen, empty_cycles);
    $display("crossing numbers restarted %0d times by a BCR, %0d by an orbit length", renumber_bcr,
             renumber_length);
    check(accepts_seen >= 15 && test_pulse_accepts >= 7 && fires_seen >= 8 && empty_cycles > 1000,
          "test reached its cases");
    check(renumber_bcr >= 2 && renumber_length >= 2, "test reached the restarts");
    if (errors == 0) begin
      $display("PASS eb_timing_tb");
    end else begin
      $display("FAIL eb_timing_tb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
