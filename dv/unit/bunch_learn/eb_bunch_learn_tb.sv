// Directed self-checking test of eb_bunch_learn against a boundary model of the learning rules
`timescale 1ns / 1ps
`include "eb_defs.vh"

// The model computes in int and updates its state with blocking assignments
// in the clocked main loop.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module eb_bunch_learn_tb #(
    parameter int NUM_SLICES = 16
);

  localparam int CHANNELS = 15;
  localparam int MASK_W = NUM_SLICES * CHANNELS;
  localparam int TAG_W = `EB_TAG_W;
  localparam int HISTORY = 1024;
  localparam int LENGTH = 40;
  localparam int SHORT_LENGTH = 32;
  localparam int K_MAX = 12;

  // Contract with the slices: they compare learn_* with the channel at
  // offset 60, present its sample at 61 and report setup changes at offset
  // 50 of channel 0 of the boundary crossing.
  localparam int OFF_PRESENT = 60;
  localparam int OFF_REPORT = 50;
  localparam int OFF_SNAPSHOT = 41;
  localparam int OFF_LEARN = 62;

  // windows of the specification and of the slice contract
  localparam int STATUS_FIRST = 60;
  localparam int STATUS_LAST = 90;
  localparam int WRITE_FIRST = 65;
  localparam int WRITE_LAST = 94;
  localparam int START_FIRST = 63;
  localparam int START_LAST = 79;
  localparam int QUIET_SPAN = STATUS_LAST - STATUS_FIRST + 1;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ports
  logic              rst_n = 1'b0;
  logic [ TAG_W-1:0] tag_41 = '0;
  logic [ TAG_W-1:0] tag_62 = '0;
  logic              learn_enable = 1'b0;
  logic [       3:0] learn_k = 4'd0;
  logic [MASK_W-1:0] learn_mask = '0;
  logic              clear_counters = 1'b0;
  logic              learn_strobe = 1'b0;
  logic [      12:0] learn_s = '0;
  logic              learn_taint = 1'b0;
  logic              gate_changed = 1'b0;
  logic              install_changed = 1'b0;

  wire               learn_valid;
  wire  [       3:0] learn_slice;
  wire  [       3:0] learn_channel;
  wire               install_start;
  wire  [       3:0] install_slice;
  wire  [       3:0] install_channel;
  wire               install_write;
  wire  [      11:0] install_crossing;
  wire  [      12:0] install_value;
  wire               learn_collecting;
  wire               learn_installing;
  wire  [       7:0] learn_status_channel;
  wire  [      11:0] learn_status_orbit;
  wire               learn_settled;
  wire  [      31:0] install_count;
  wire  [      31:0] discard_count;
  wire               learn_discard;

  eb_bunch_learn #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .tag_41              (tag_41),
      .tag_62              (tag_62),
      .learn_enable        (learn_enable),
      .learn_k             (learn_k),
      .learn_mask          (learn_mask),
      .clear_counters      (clear_counters),
      .learn_strobe        (learn_strobe),
      .learn_s             (learn_s),
      .learn_taint         (learn_taint),
      .gate_changed        (gate_changed),
      .install_changed     (install_changed),
      .learn_valid         (learn_valid),
      .learn_slice         (learn_slice),
      .learn_channel       (learn_channel),
      .install_start       (install_start),
      .install_slice       (install_slice),
      .install_channel     (install_channel),
      .install_write       (install_write),
      .install_crossing    (install_crossing),
      .install_value       (install_value),
      .learn_collecting    (learn_collecting),
      .learn_installing    (learn_installing),
      .learn_status_channel(learn_status_channel),
      .learn_status_orbit  (learn_status_orbit),
      .learn_settled       (learn_settled),
      .install_count       (install_count),
      .discard_count       (discard_count),
      .learn_discard       (learn_discard)
  );

  int   errors = 0;
  int   now = -1;
  event tick;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR cycle %0d: %s", now, what);
    end
  endtask

  // ---------------------------------------------------------------------
  // timing tag, as eb_timing makes it, kept for the last HISTORY cycles
  // ---------------------------------------------------------------------
  int gen_phase;
  int gen_crossing;
  int gen_index;
  int gen_length;
  int gen_serial;
  bit gen_start;
  bit gen_renumber;
  int realign_at = -1;
  int length_next = 0;

  // Train positions and the settled flag follow the bunch pattern as the
  // specification defines them. Limits 0 stand for a set map of zeros, any
  // other value for one nonzero set map. A pattern or limits commit waits for
  // the next boundary that ends an orbit.
  bit gen_empty[4096];
  bit pattern_next[4096];
  bit pattern_written = 0;
  int gen_limits = 0;
  int limits_next = -1;
  int gen_position;
  bit gen_settled;
  bit gen_sets_on;
  bit unsettle_next = 0;
  logic [TAG_W-1:0] tag_ring[HISTORY];
  int serial_ring[HISTORY];

  function automatic logic [TAG_W-1:0] make_tag();
    logic [TAG_W-1:0] tag = '0;
    tag[`EB_TAG_PHASE] = gen_phase;
    tag[`EB_TAG_CROSSING] = gen_crossing;
    tag[`EB_TAG_INDEX] = gen_index;
    tag[`EB_TAG_ORBIT_START] = gen_start;
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    tag[`EB_TAG_RESTART] = gen_renumber;
    tag[`EB_TAG_SETTLED] = gen_settled;
    tag[`EB_TAG_SETS_ON] = gen_sets_on;
    return tag;
  endfunction

  // A realignment stands for a BCR in phase 14 of crossing realign_at, and a
  // length change for a commit of a new orbit length at the next boundary.
  // unsettle_next clears the settled flag at the next boundary without a
  // restart, a tag that eb_timing never makes with a nonzero set map, to see
  // that the engine still lets an install orbit run there.
  function automatic void tag_advance();
    int previous_position = gen_position;
    bit disruption = 0;
    if (gen_phase == 14) begin
      gen_phase = 0;
      gen_index = (gen_index + 1) % 4096;
      if (gen_crossing == realign_at) begin
        gen_crossing = 0;
        gen_start = 1;
        gen_renumber = 1;
        gen_serial++;
        realign_at = -1;
        disruption = 1;
      end else if (gen_crossing >= gen_length - 1) begin
        bit pattern_commit = pattern_written;
        gen_crossing = 0;
        gen_start = 1;
        gen_renumber = (length_next != 0) && (length_next != gen_length);
        disruption = gen_renumber || pattern_commit || unsettle_next;
        if (length_next != 0) gen_length = length_next;
        length_next = 0;
        if (limits_next >= 0) begin
          if (limits_next != gen_limits) gen_renumber = 1;
          gen_limits  = limits_next;
          limits_next = -1;
        end
        if (pattern_commit) begin
          gen_empty = pattern_next;
          pattern_written = 0;
          if (gen_limits != 0) gen_renumber = 1;
        end
        unsettle_next = 0;
        gen_serial++;
      end else begin
        gen_crossing++;
        gen_start = 0;
        gen_renumber = 0;
      end
      gen_position = gen_empty[gen_crossing] ? 0 : ((previous_position < 255) ? previous_position + 1 : 255);
      gen_settled = !disruption && (gen_settled || previous_position == 0 || previous_position == 255);
      gen_sets_on = (gen_limits != 0);
    end else begin
      gen_phase++;
    end
  endfunction

  // pattern written now, committed at the next boundary
  function automatic void write_pattern(int empty[]);
    foreach (pattern_next[x]) pattern_next[x] = 1'b0;
    foreach (empty[i]) pattern_next[empty[i]] = 1'b1;
    pattern_written = 1;
  endfunction

  function automatic void write_filled_pattern();
    foreach (pattern_next[x]) pattern_next[x] = 1'b0;
    pattern_written = 1;
  endfunction

  function automatic logic [TAG_W-1:0] tag_at(int cycle);
    if (cycle < 0) return '0;
    return tag_ring[cycle%HISTORY];
  endfunction

  function automatic int serial_at(int cycle);
    if (cycle < 0) return -1;
    return serial_ring[cycle%HISTORY];
  endfunction

  function automatic bit is_boundary(logic [TAG_W-1:0] tag);
    return tag[`EB_TAG_VALID] && tag[`EB_TAG_ORBIT_START] && (tag[`EB_TAG_PHASE] == 0);
  endfunction

  // ---------------------------------------------------------------------
  // filter sums, taints and setup changes of the slices
  // ---------------------------------------------------------------------
  // Clamped sum of channel g at crossing x of orbit n, a fixed function so
  // the model and the slices agree. Some entries sit at the range limits.
  function automatic int sample_value(int g, int n, int x);
    int unsigned h;
    h = g * 32'h9E3779B1 ^ n * 32'h85EBCA77 ^ x * 32'hC2B2AE3D ^ 32'h27D4EB2F;
    h ^= h >> 15;
    h *= 32'h2C1B3C6D;
    h ^= h >> 12;
    h *= 32'h297A2D39;
    h ^= h >> 15;
    if (x % 9 == 4) return 4095 - (h % 3);
    if (x % 9 == 7) return -4096 + (h % 3);
    return int'(h % 8192) - 4096;
  endfunction

  bit taints[longint];
  bit taint_orbits[longint];
  bit changes[longint];

  function automatic longint sample_key(int g, int n, int x);
    return (longint'(g) << 32) | (longint'(n) << 12) | x;
  endfunction

  function automatic longint orbit_key(int g, int n);
    return (longint'(g) << 32) | n;
  endfunction

  function automatic void add_taint(int g, int n, int x);
    taints[sample_key(g, n, x)]   = 1;
    taint_orbits[orbit_key(g, n)] = 1;
  endfunction

  // setup of channel g changes at the boundary that starts orbit n
  function automatic void add_change(int n, int g);
    changes[orbit_key(g, n)] = 1;
  endfunction

  function automatic bit has_change(int n, int g);
    return changes.exists(orbit_key(g, n));
  endfunction

  // slice side: presented samples, setup reports, armed install
  bit armed = 0;
  int armed_g = 0;
  int samples_presented = 0;

  function automatic int channel_of(logic [3:0] slice, logic [3:0] channel);
    return slice * CHANNELS + channel;
  endfunction

  // ---------------------------------------------------------------------
  // model of the learning rules
  // ---------------------------------------------------------------------
  typedef struct {
    int g;
    int k;
    int start;
    bit dropped;
  } install_t;

  typedef struct {
    int t0;
    int serial;
    bit renumber;
    bit sets_on;
    bit settled;
    bit held;
    bit gate_drop;
    bit install_drop;
    int discards;
    int installs;
    int gate_start;
    bit install_start;
    bit before_collecting;
    bit before_installing;
    int before_g;
    int before_orbit;
    bit before_settled;
    int unsigned before_install_count;
    int unsigned before_discard_count;
    bit after_collecting;
    bit after_installing;
    int after_g;
    int after_orbit;
    bit pulse_seen;
  } boundary_t;

  typedef struct {
    int t0;
    int g;
    int orbit;
  } start_t;

  typedef struct {
    int t0;
    int g;
    int x;
    int value;
    int orbit;
  } write_t;

  bit m_col_valid = 0;
  int m_col_g;
  int m_col_k;
  int m_col_start;
  bit m_ins_valid = 0;
  int m_ins_g;
  int m_ins_orbit;
  int m_last = -1;
  int m_serial = -1;
  bit m_settled = 0;
  int unsigned m_install_count = 0;
  int unsigned m_discard_count = 0;
  install_t install_rec[int];
  boundary_t records[$];
  start_t starts[$];
  write_t writes[$];
  int gate_log[$];

  int install_offset = -1;
  int discard_offset = -1;
  int writes_seen = 0;
  int starts_seen = 0;
  int optional_writes_skipped = 0;

  function automatic int model_next(logic [MASK_W-1:0] mask);
    for (int step = 1; step <= MASK_W; step++) begin
      int g = (m_last < 0) ? step - 1 : (m_last + step) % MASK_W;
      if (mask[g]) return g;
    end
    return -1;
  endfunction

  function automatic int model_mean(int g, int k, int start, int x);
    int sum = 0;
    for (int n = start; n < start + (1 << k); n++) sum += sample_value(g, n, x);
    return (k == 0) ? sum : ((sum + (1 << (k - 1))) >>> k);
  endfunction

  function automatic void model_boundary(int t0, int n, bit renumber, bit sets_on, bit settled);
    boundary_t r;
    bit enable = learn_enable;
    int k = (learn_k > K_MAX) ? K_MAX : learn_k;
    logic [MASK_W-1:0] mask = learn_mask;
    bit keep = 0;

    r = '{default: 0};
    r.t0 = t0;
    r.serial = n;
    r.renumber = renumber;
    r.sets_on = sets_on;
    r.settled = settled;
    r.gate_start = -1;
    r.before_collecting = m_col_valid;
    r.before_installing = m_ins_valid;
    r.before_g = m_col_g;
    r.before_orbit = m_serial - m_col_start;
    r.before_settled = m_settled;
    r.before_install_count = m_install_count;
    r.before_discard_count = m_discard_count;

    // the install orbit that ends here
    if (m_ins_valid) begin
      if (renumber || has_change(n, m_ins_g)) begin
        r.discards++;
        r.install_drop = 1;
        install_rec[m_ins_orbit].dropped = 1;
      end else begin
        r.installs++;
      end
      m_ins_valid = 0;
    end

    // the collecting gate
    if (m_col_valid) begin
      bit tainted = 0;
      bit done = (n - m_col_start) == (1 << m_col_k);
      for (int s = m_col_start; s < n; s++) begin
        if (taint_orbits.exists(orbit_key(m_col_g, s))) tainted = 1;
      end
      if (renumber || has_change(n, m_col_g) || tainted || !enable || !mask[m_col_g]) begin
        r.discards++;
        r.gate_drop = 1;
      end else if (done) begin
        m_ins_valid = 1;
        m_ins_g = m_col_g;
        m_ins_orbit = n;
        install_rec[n] = '{g: m_col_g, k: m_col_k, start: m_col_start, dropped: 0};
        starts.push_back('{t0: t0, g: m_col_g, orbit: n});
        r.install_start = 1;
      end else begin
        keep = 1;
      end
    end

    // The next gate waits while the sets are on and the positions are not
    // settled, and the channel it would have started with is tried again at
    // the next boundary.
    if (!keep) begin
      m_col_valid = 0;
      if (enable && (mask != '0) && sets_on && !settled) begin
        r.held = 1;
      end else if (enable && (mask != '0)) begin
        m_col_valid = 1;
        m_col_g = model_next(mask);
        m_col_k = k;
        m_col_start = n;
        m_last = m_col_g;
        r.gate_start = m_col_g;
        gate_log.push_back(m_col_g);
      end
    end

    m_serial  = n;
    m_settled = settled;
    m_install_count += r.installs;
    m_discard_count += r.discards;
    r.after_collecting = m_col_valid;
    r.after_installing = m_ins_valid;
    r.after_g = m_col_g;
    r.after_orbit = n - m_col_start;
    records.push_back(r);
  endfunction

  // expected install write of crossing x, made when its tag reaches offset 62
  function automatic void model_crossing(int t0, int n, int x);
    if (install_rec.exists(n)) begin
      install_t rec = install_rec[n];
      writes.push_back('{t0: t0, g: rec.g, x: x, value: model_mean(rec.g, rec.k, rec.start, x),
                       orbit: n});
    end
  endfunction

  function automatic bit dropped(int orbit);
    return install_rec.exists(orbit) && install_rec[orbit].dropped;
  endfunction

  // ---------------------------------------------------------------------
  // comparison
  // ---------------------------------------------------------------------
  function automatic bit near_boundary(int t0, int lo, int hi);
    foreach (records[i]) begin
      if (records[i].t0 != t0 && records[i].t0 >= t0 + lo && records[i].t0 <= t0 + hi) return 1;
    end
    return 0;
  endfunction

  task automatic compare_status(bit collecting, bit installing, int g, int orbit, bit settled,
                                int unsigned installs, int unsigned discards, string when);
    check(learn_collecting == collecting, $sformatf(
          "%s: collecting %0d, model %0d", when, learn_collecting, collecting));
    check(learn_installing == installing, $sformatf(
          "%s: installing %0d, model %0d", when, learn_installing, installing));
    check(learn_valid == collecting, $sformatf(
          "%s: learn_valid %0d, model %0d", when, learn_valid, collecting));
    check(learn_settled == settled, $sformatf(
          "%s: settled %0d, model %0d", when, learn_settled, settled));
    if (collecting) begin
      check(learn_status_channel == g, $sformatf(
            "%s: status channel %0d, model %0d", when, learn_status_channel, g));
      check(learn_status_orbit == orbit, $sformatf(
            "%s: status orbit %0d, model %0d", when, learn_status_orbit, orbit));
      check(channel_of(learn_slice, learn_channel) == g, $sformatf(
            "%s: learning channel %0d, model %0d", when, channel_of(learn_slice, learn_channel), g
            ));
    end
    check(install_count == installs, $sformatf(
          "%s: install count %0d, model %0d", when, install_count, installs));
    check(discard_count == discards, $sformatf(
          "%s: discard count %0d, model %0d", when, discard_count, discards));
  endtask

  task automatic compare_cycle(int t);
    // status before and after each boundary
    foreach (records[i]) begin
      boundary_t r = records[i];
      if (t == r.t0 + STATUS_FIRST - 1 && !near_boundary(r.t0, -QUIET_SPAN, -1)) begin
        compare_status(r.before_collecting, r.before_installing, r.before_g, r.before_orbit,
                       r.before_settled, r.before_install_count, r.before_discard_count, $sformatf(
                       "before boundary of orbit %0d", r.serial));
      end
      if (t == r.t0 + STATUS_LAST + 1 && !near_boundary(r.t0, 1, QUIET_SPAN)) begin
        compare_status(r.after_collecting, r.after_installing, r.after_g, r.after_orbit, r.settled,
                       m_install_count, m_discard_count, $sformatf(
                       "after boundary of orbit %0d", r.serial));
      end
      if (t == r.t0 + STATUS_LAST + 1 && r.discards > 0) begin
        check(r.pulse_seen, $sformatf("no discard pulse for orbit %0d", r.serial));
      end
      if (t > r.t0 + STATUS_FIRST - 1 && t <= r.t0 + STATUS_LAST) begin
        if (r.installs > 0 && install_offset < 0 && install_count != r.before_install_count)
          install_offset = t - r.t0;
        if (r.discards > 0 && discard_offset < 0 && discard_count != r.before_discard_count)
          discard_offset = t - r.t0;
      end
    end
    while (records.size() > 0 && records[0].t0 + STATUS_LAST + 2 < t) void'(records.pop_front());

    // discard pulses
    if (learn_discard) begin
      bit matched = 0;
      foreach (records[i]) begin
        if (t >= records[i].t0 + STATUS_FIRST && t <= records[i].t0 + STATUS_LAST &&
            records[i].discards > 0) begin
          records[i].pulse_seen = 1;
          matched = 1;
        end
      end
      check(matched, "discard pulse outside the window of a boundary with a discard");
    end

    // install starts
    if (install_start) begin
      int g = channel_of(install_slice, install_channel);
      bit matched = 0;
      starts_seen++;
      while (!matched && starts.size() > 0) begin
        start_t s = starts[0];
        if (s.g == g && t >= s.t0 + START_FIRST && t <= s.t0 + START_LAST) begin
          matched = 1;
          void'(starts.pop_front());
        end else if (dropped(s.orbit)) begin
          void'(starts.pop_front());
        end else begin
          break;
        end
      end
      check(matched, $sformatf("install_start of channel %0d not expected", g));
    end
    while (starts.size() > 0 && t > starts[0].t0 + START_LAST) begin
      check(dropped(starts[0].orbit), $sformatf(
            "no install_start for channel %0d at orbit %0d", starts[0].g, starts[0].orbit));
      void'(starts.pop_front());
    end

    // install writes; those of a discarded install may or may not come
    if (install_write) begin
      int g = channel_of(install_slice, install_channel);
      writes_seen++;
      while (writes.size() > 0 && dropped(
          writes[0].orbit
      ) && !(writes[0].g == g && writes[0].x == install_crossing)) begin
        void'(writes.pop_front());
        optional_writes_skipped++;
      end
      if (writes.size() == 0) begin
        check(0, $sformatf(
              "install write of channel %0d crossing %0d not expected", g, install_crossing));
      end else begin
        write_t w = writes.pop_front();
        check(w.g == g && w.x == install_crossing && w.value == $signed(install_value), $sformatf(
              "install write channel %0d crossing %0d value %0d, model %0d %0d %0d",
              g,
              install_crossing,
              $signed(
                  install_value
              ),
              w.g,
              w.x,
              w.value
              ));
        check(t >= w.t0 + WRITE_FIRST && t <= w.t0 + WRITE_LAST, $sformatf(
              "install write of crossing %0d at offset %0d", w.x, t - w.t0));
      end
    end
    while (writes.size() > 0 && t > writes[0].t0 + WRITE_LAST) begin
      if (!dropped(writes[0].orbit)) begin
        check(0, $sformatf("no install write of channel %0d crossing %0d", writes[0].g, writes[0].x
              ));
      end else begin
        optional_writes_skipped++;
      end
      void'(writes.pop_front());
    end
  endtask

  // ---------------------------------------------------------------------
  // main loop: compare, step the model, then drive the next cycle
  // ---------------------------------------------------------------------
  initial begin
    logic [TAG_W-1:0] tag;
    int g;
    int n;
    int x;
    repeat (4) @(posedge clk);

    gen_phase = 0;
    gen_crossing = 0;
    gen_index = 0;
    gen_length = LENGTH;
    gen_serial = 0;
    gen_start = 1;
    gen_renumber = 0;
    foreach (gen_empty[x]) gen_empty[x] = (x == 20) || (x >= 37);
    gen_position = gen_empty[0] ? 0 : 1;
    gen_settled = 0;
    gen_sets_on = 0;
    tag_ring[0] = make_tag();
    serial_ring[0] = 0;
    rst_n <= 1'b1;

    forever begin
      @(posedge clk);
      now++;

      compare_cycle(now);

      tag = tag_at(now - OFF_SNAPSHOT);
      if (is_boundary(tag))
        model_boundary(now - OFF_SNAPSHOT, serial_at(now - OFF_SNAPSHOT), tag[`EB_TAG_RESTART],
                       tag[`EB_TAG_SETS_ON], tag[`EB_TAG_SETTLED]);
      tag = tag_at(now - OFF_LEARN);
      if (tag[`EB_TAG_VALID] && tag[`EB_TAG_PHASE] == 0)
        model_crossing(now - OFF_LEARN, serial_at(now - OFF_LEARN), tag[`EB_TAG_CROSSING]);
      if (clear_counters) begin
        m_install_count = 0;
        m_discard_count = 0;
      end

      // tag of the next cycle
      tag_advance();
      tag_ring[(now+1)%HISTORY] = make_tag();
      serial_ring[(now+1)%HISTORY] = gen_serial;
      tag_41 <= tag_at(now + 1 - OFF_SNAPSHOT);
      tag_62 <= tag_at(now + 1 - OFF_LEARN);

      // slices: sample of the learning channel, registered at offset 61
      tag = tag_at(now - OFF_PRESENT);
      if (tag[`EB_TAG_VALID] && learn_valid && learn_channel == tag[`EB_TAG_PHASE]) begin
        g = channel_of(learn_slice, learn_channel);
        n = serial_at(now - OFF_PRESENT);
        x = tag[`EB_TAG_CROSSING];
        learn_strobe <= 1'b1;
        learn_s <= sample_value(g, n, x);
        learn_taint <= taints.exists(sample_key(g, n, x));
        samples_presented++;
      end else begin
        learn_strobe <= 1'b0;
        learn_s <= '0;
        learn_taint <= 1'b0;
      end

      // slices: install armed by install_start, setup reports at offset 50
      if (install_start) begin
        armed   = 1;
        armed_g = channel_of(install_slice, install_channel);
      end
      tag = tag_at(now + 1 - OFF_REPORT);
      if (is_boundary(tag)) begin
        n = serial_at(now + 1 - OFF_REPORT);
        gate_changed <= learn_valid && has_change(n, channel_of(learn_slice, learn_channel));
        install_changed <= armed && has_change(n, armed_g);

        // An armed install becomes the installed bit here unless a clear
        // wins, so it must belong to the install orbit that ends here.
        if (armed) begin
          check(install_rec.exists(n - 1) && install_rec[n-1].g == armed_g, $sformatf(
                "install of channel %0d armed in the slices past its install orbit", armed_g));
        end
        armed = 0;
      end else begin
        gate_changed <= 1'b0;
        install_changed <= 1'b0;
      end

      ->tick;
    end
  end

  // ---------------------------------------------------------------------
  // test steps
  // ---------------------------------------------------------------------
  task automatic wait_boundary(int offset);
    do @(tick); while (!is_boundary(tag_at(now - offset)));
  endtask

  // one orbit, returning just after the model has decided its boundary
  task automatic orbit();
    wait_boundary(OFF_SNAPSHOT);
  endtask

  task automatic orbits(int count);
    repeat (count) orbit();
  endtask

  function automatic boundary_t last_record();
    return records[records.size()-1];
  endfunction

  function automatic int gate_orbit();
    return m_serial - m_col_start;
  endfunction

  // Channel numbers of the test steps are written for the large build and
  // folded into the channels that the build has.
  function automatic int ch(int g);
    return (g < 0) ? g : g % MASK_W;
  endfunction

  task automatic wait_gate(int channel, int orbit_in_gate);
    int g = ch(channel);
    int guard = 0;
    while (!(m_col_valid && m_col_g == g && gate_orbit() == orbit_in_gate)) begin
      orbit();
      guard++;
      if (guard > 100) $fatal(1, "gate of channel %0d orbit %0d never came", g, orbit_in_gate);
    end
  endtask

  task automatic wait_install(int channel);
    int g = ch(channel);
    int guard = 0;
    while (!(m_ins_valid && m_ins_g == g)) begin
      orbit();
      guard++;
      if (guard > 100) $fatal(1, "install of channel %0d never came", g);
    end
  endtask

  // register writes whose handshake is in the cycle that has just ended
  task automatic set_mask(int channels[]);
    logic [MASK_W-1:0] mask = '0;
    foreach (channels[i]) mask[ch(channels[i])] = 1'b1;
    learn_mask <= mask;
  endtask

  task automatic set_bit(int g, bit value);
    logic [MASK_W-1:0] mask = learn_mask;
    mask[ch(g)] = value;
    learn_mask <= mask;
  endtask

  task automatic set_config(bit enable, int k);
    learn_enable <= enable;
    learn_k <= k;
  endtask

  task automatic pulse_clear();
    clear_counters <= 1'b1;
    @(tick);
    clear_counters <= 1'b0;
  endtask

  task automatic expect_that(bit condition, string what);
    check(condition, {"test step: ", what});
  endtask

  // the boundary decided last, with its discards and installs
  task automatic expect_boundary(int discards, int installs, int gate_start, string what);
    boundary_t r = last_record();
    expect_that(r.discards == discards && r.installs == installs && r.gate_start == ch(gate_start),
                $sformatf(
                "%s: discards %0d installs %0d next %0d", what, r.discards, r.installs, r.gate_start
                ));
  endtask

  // the collecting gate was discarded and the next one starts with next
  task automatic expect_drop(int next, string what);
    boundary_t r = last_record();
    expect_that(r.gate_drop && r.gate_start == ch(next), $sformatf(
                "%s: gate discarded %0d, next %0d", what, r.gate_drop, r.gate_start));
  endtask

  // LEARN_STATUS.settled of the boundary decided last, just outside its window
  task automatic expect_settled_shown(bit old_value, bit new_value, string what);
    int t0 = last_record().t0;
    while (now < t0 + STATUS_FIRST - 1) @(tick);
    expect_that(learn_settled == old_value, $sformatf(
                "%s: settled %0d before the window", what, learn_settled));
    while (now < t0 + STATUS_LAST + 1) @(tick);
    expect_that(learn_settled == new_value, $sformatf(
                "%s: settled %0d after the window", what, learn_settled));
  endtask

  // next channel of a mask of three after channel g, wrapping
  function automatic int next_of_three(int first, int g);
    return (g == ch(first + 2)) ? ch(first) : g + 1;
  endfunction

  task automatic expect_order(int expected[], string what);
    bit same = (gate_log.size() == expected.size());
    if (same) foreach (expected[i]) if (gate_log[i] != ch(expected[i])) same = 0;
    expect_that(same, {what, ": order of gates"});
    if (!same) foreach (gate_log[i]) $display("  gate %0d channel %0d", i, gate_log[i]);
    gate_log.delete();
  endtask

  initial begin
    int short_gate;
    int held_channel;
    int previous_channel;
    int unsettled_boundaries;
    @(tick);

    // idle while disabled, with and without mask bits
    orbits(3);
    set_mask('{0, 5});
    orbits(3);
    expect_that(!m_col_valid && m_discard_count == 0, "idle while disabled");

    // k = 0, ascending with gaps, wrapping from 239 to 0
    set_mask('{0, 5, 14, 15, 100, 239});
    set_config(1, 0);
    orbits(14);
    expect_order('{0, 5, 14, 15, 100, 239, 0, 5, 14, 15, 100, 239, 0, 5}, "k = 0");
    expect_that(m_install_count >= 11, "k = 0 installs");

    // k = 1 and k = 2
    set_mask('{3, 44, 239});
    set_config(1, 1);
    orbits(10);
    set_config(1, 2);
    orbits(16);

    // k taken when the gate starts, values above 12 act as 12
    set_mask('{10, 11});
    wait_gate(10, 1);
    set_config(1, 0);
    orbits(3);
    expect_boundary(0, 0, 11, "gate of k = 2 installs after four orbits");
    expect_that(install_rec[m_serial].k == 2 && m_col_k == 0, "k latched at gate start");
    orbits(2);
    set_config(1, 15);
    orbit();
    expect_that(m_col_k == 12, "k above 12 acts as 12");
    set_config(1, 1);

    // one mask bit: the channel relearns while it installs
    set_mask('{77});
    orbits(7);
    expect_that(m_ins_valid && m_col_g == ch(77) && m_ins_g == ch(77), "relearn while installing");

    // a gate that may end at the boundary names the next channel early, so
    // these pairs test the first crossing of both outcomes
    set_mask('{14, 15});
    wait_gate(14, 0);
    add_taint(ch(14), m_serial, LENGTH - 1);
    orbit();
    expect_drop(15, "taint in the last crossing of channel 14");
    wait_gate(14, 1);
    orbits(2);

    set_mask('{13, 30});
    wait_gate(13, 0);
    add_taint(ch(13), m_serial, LENGTH - 1);
    orbit();
    expect_drop(30, "taint in the last crossing of channel 13");
    wait_gate(13, 1);
    orbits(2);

    set_mask('{12, 45});
    wait_gate(12, 0);
    add_taint(ch(12), m_serial, LENGTH - 1);
    orbit();
    expect_drop(45, "taint in the last crossing of channel 12");
    wait_gate(12, 1);
    orbits(2);

    set_mask('{1, 30});
    wait_gate(1, 0);
    add_taint(ch(1), m_serial, LENGTH - 1);
    orbit();
    expect_drop(30, "taint in the last crossing of channel 1");
    wait_gate(1, 1);
    orbits(2);

    set_mask('{14, 16});
    wait_gate(16, 1);
    orbits(3);

    // taint in the middle of a gate of k = 2
    set_mask('{70, 71});
    set_config(1, 2);
    wait_gate(70, 1);
    add_taint(ch(70), m_serial, 17);
    orbit();
    expect_boundary(1, 0, 71, "taint in orbit 1 of 4");

    // taint in the install orbit counts against the new gate only
    set_mask('{70});
    set_config(1, 1);
    wait_install(70);
    expect_that(m_col_valid && m_col_g == ch(70) && gate_orbit() == 0, "relearning during install");
    add_taint(ch(70), m_serial, 5);
    orbit();
    expect_boundary(1, 1, 70, "taint in the install orbit");

    // crossing numbers restart in the middle of a gate, with an install running
    set_mask('{20, 21, 22});
    set_config(1, 1);
    wait_gate(21, 0);
    expect_that(m_ins_valid && m_ins_g == ch(20), "install of channel 20 during gate of 21");
    realign_at = 10;
    orbit();
    expect_boundary(2, 0, 22, "realignment in the middle of a gate and an install");
    expect_that(last_record().renumber, "realignment restarts the crossing numbers");

    // at the boundary that would open the install orbit (k = 1)
    wait_gate(22, 1);
    expect_that(!m_ins_valid, "no install running in the last orbit of a k = 1 gate");
    length_next = SHORT_LENGTH;
    orbit();
    expect_boundary(1, 0, 20, "length change at the end of a gate");

    // at the boundary that closes the install orbit
    wait_install(20);
    length_next = LENGTH;
    orbit();
    expect_boundary(2, 0, 22, "length change at the end of an install orbit");

    // k = 0: every boundary closes an install orbit and a gate
    set_config(1, 0);
    orbits(3);
    expect_that(m_ins_valid, "k = 0 install running");
    length_next = SHORT_LENGTH;
    orbit();
    expect_that(last_record().discards == 2 && last_record().installs == 0,
                "length change with k = 0 discards two");
    orbits(3);

    // crossing numbers restart one crossing after a boundary that opened an
    // install orbit: the install and the new gate are both discarded
    // A mask write after the first snapshot reaches only the second, so the
    // two boundaries must keep their own snapshots.
    wait_boundary(1);
    realign_at = 0;
    orbit();
    expect_that(last_record().install_start && last_record().gate_start >= 0,
                "install and gate opened before the short orbit");
    short_gate = last_record().gate_start;
    set_bit(short_gate, 0);
    orbit();
    set_bit(short_gate, 1);
    expect_that(last_record().renumber && last_record().t0 == records[records.size()-2].t0 + 15,
                "boundary one crossing later");
    expect_that(
        last_record().install_drop && last_record().gate_drop && last_record().installs == 0,
        "realignment one crossing after a boundary discards two");
    orbits(4);
    length_next = LENGTH;
    orbits(3);

    // setup changes of the collecting and the installing channel
    set_mask('{50, 51});
    set_config(1, 1);
    wait_gate(50, 0);
    add_change(m_serial + 1, ch(50));
    add_change(m_serial + 1, ch(99));
    orbit();
    expect_drop(51, "setup change in the middle of a gate");
    wait_gate(51, 1);
    add_change(m_serial + 1, ch(51));
    orbit();
    expect_drop(50, "setup change at the end of a gate");
    expect_that(!m_ins_valid, "no install after the change at the end of a gate");
    wait_install(50);
    add_change(m_serial + 1, ch(50));
    orbit();
    expect_that(
        last_record().install_drop && !last_record().gate_drop &&
                last_record().installs == 0 && m_col_g == ch(
        51), "setup change at the end of an install");
    orbits(4);

    set_mask('{60});
    set_config(1, 0);
    orbits(2);
    expect_that(m_ins_valid && m_ins_g == ch(60) && m_col_g == ch(60),
                "channel 60 installs and learns");
    add_change(m_serial + 1, ch(60));
    orbit();
    expect_boundary(2, 0, 60, "setup change of a channel that installs and learns");
    orbits(2);

    // mask and enable
    set_mask('{80, 81, 82});
    set_config(1, 2);
    wait_gate(80, 1);
    set_bit(80, 0);
    orbit();
    expect_drop(81, "mask bit cleared while collecting");

    // a write in T0(B)+41 is seen one boundary later, one in T0(B)+40 at B
    set_bit(80, 1);
    wait_gate(80, 1);
    wait_boundary(OFF_SNAPSHOT);
    set_bit(80, 0);
    expect_that(last_record().discards == 0 && m_col_g == ch(80), "write at +41 not seen");
    orbit();
    expect_boundary(1, 0, 81, "write at +41 seen at the next boundary");
    set_bit(80, 1);
    wait_gate(81, 1);
    wait_boundary(OFF_SNAPSHOT - 1);
    set_bit(81, 0);
    orbit();
    expect_boundary(1, 0, 82, "write at +40 seen at the boundary");
    set_bit(81, 1);

    // cleared at the boundary that ends the gate, then during its install
    wait_gate(82, 3);
    set_bit(82, 0);
    orbit();
    expect_boundary(1, 0, 80, "mask bit cleared at the end of a gate");
    set_bit(82, 1);
    wait_install(80);
    set_bit(80, 0);
    orbit();
    expect_boundary(0, 1, -1, "mask bit cleared during the install orbit");
    set_bit(80, 1);

    // enable cleared with a gate collecting and an install running
    set_config(1, 1);
    wait_install(82);
    set_config(0, 1);
    orbit();
    expect_boundary(1, 1, -1, "enable cleared");
    expect_that(!m_col_valid, "idle after enable cleared");
    orbits(2);
    set_config(1, 1);
    orbit();
    expect_boundary(0, 0, 81, "learning resumes after the last visited channel");
    orbits(3);

    // counters cleared far from a boundary, then in the cycle of an increment
    wait_boundary(300);
    pulse_clear();
    orbits(2);
    expect_that(discard_offset >= STATUS_FIRST && install_offset >= STATUS_FIRST,
                "increment offsets measured");
    set_mask('{90, 91});
    set_config(1, 0);
    orbits(2);
    wait_gate(90, 0);
    add_taint(ch(90), m_serial, 3);
    orbit();
    expect_that(last_record().discards == 1 && last_record().installs == 1,
                "boundary with an install and a discard");
    while (now < last_record().t0 + discard_offset - 2) @(tick);
    pulse_clear();
    expect_that(install_offset == discard_offset, "both counters change in one cycle");
    orbits(3);

    // Coefficient sets on: a limits commit restarts the positions but does
    // not unsettle them, so a gate starts at once.
    set_mask('{33, 34, 35});
    set_config(1, 0);
    limits_next = 1;
    orbit();
    expect_that(
        last_record().renumber && last_record().sets_on && last_record().settled &&
                last_record().gate_start >= 0,
        "limits commit at a settled boundary");
    previous_channel = last_record().gate_start;
    orbit();
    expect_boundary(0, 0, next_of_three(33, previous_channel),
                    "gates go on after the limits commit");

    // A pattern without empty crossings committed after the empty crossing
    // 39 settles 255 crossings later, so boundaries 1 to 6 after the commit
    // are not settled either.
    held_channel = next_of_three(33, last_record().gate_start);
    write_filled_pattern();
    orbit();
    expect_that(
        last_record().renumber && !last_record().settled && last_record().held &&
                last_record().discards == 2,
        "pattern commit with the sets on");
    expect_boundary(2, 0, -1, "no gate starts at the pattern commit");
    expect_settled_shown(1, 0, "pattern commit");
    unsettled_boundaries = 0;
    orbit();
    while (!last_record().settled && unsettled_boundaries < 20) begin
      expect_boundary(0, 0, -1, "no gate starts while the positions are not settled");
      unsettled_boundaries++;
      orbit();
    end
    expect_that(unsettled_boundaries == 6, $sformatf(
                "%0d boundaries without settled positions after the commit", unsettled_boundaries));
    expect_boundary(0, 0, held_channel, "the held channel starts once the positions settle");
    expect_settled_shown(0, 1, "positions settled");
    orbit();

    // back to a pattern with empty crossings: only the commit boundary waits
    held_channel = next_of_three(33, last_record().gate_start);
    write_pattern('{20, 37, 38, 39});
    orbit();
    expect_boundary(2, 0, -1, "pattern commit with the sets on, no gate starts");
    expect_that(last_record().held && !last_record().settled, "commit boundary not settled");
    orbit();
    expect_boundary(0, 0, held_channel, "next boundary is settled and starts the held channel");
    orbits(2);

    // Every limit zero: the settled flag is not looked at. A pattern commit
    // then unsettles the positions without a restart, and the gates go on
    // starting and installing.
    limits_next = 0;
    orbit();
    expect_that(last_record().renumber && !last_record().sets_on, "limits back to zero");
    orbit();
    write_filled_pattern();
    previous_channel = last_record().gate_start;
    orbit();
    expect_that(!last_record().renumber && !last_record().settled && !last_record().sets_on,
                "pattern commit with every limit zero");
    expect_boundary(0, 1, next_of_three(33, previous_channel),
                    "gate starts at a boundary without settled positions");
    expect_that(last_record().install_start, "install orbit begins without settled positions");
    previous_channel = last_record().gate_start;
    orbit();
    expect_boundary(0, 1, next_of_three(33, previous_channel),
                    "install finishes at a boundary without settled positions");
    expect_that(!last_record().settled, "second boundary still not settled");
    write_pattern('{20, 37, 38, 39});
    orbits(3);
    expect_that(last_record().settled, "settled again");

    // An install orbit that begins at a boundary with the sets on and the
    // positions not settled still runs and installs.
    limits_next = 1;
    orbit();
    orbit();
    expect_that(last_record().sets_on && last_record().settled && m_col_valid,
                "gate collecting with the sets on");
    held_channel  = next_of_three(33, last_record().gate_start);
    unsettle_next = 1;
    orbit();
    expect_that(!last_record().renumber && !last_record().settled && last_record().held,
                "boundary not settled without a restart");
    expect_boundary(0, 1, -1, "the install orbit begins, no gate starts");
    expect_that(last_record().install_start && m_ins_valid, "install orbit runs");
    expect_settled_shown(1, 0, "unsettled without a restart");
    orbit();
    expect_boundary(0, 1, held_channel, "the install finishes and the held channel starts");
    expect_that(last_record().settled, "settled at the next boundary");
    orbits(2);
    limits_next = 0;
    orbits(2);

    // stop learning and let the last install finish
    set_config(0, 0);
    orbits(3);
    expect_boundary(0, 0, -1, "idle at the end");
    repeat (200) @(tick);
    expect_that(writes.size() == 0 && starts.size() == 0, "every expected install came");
    $display(
        "orbits %0d, samples %0d, install writes %0d (%0d optional skipped), install starts %0d",
        m_serial, samples_presented, writes_seen, optional_writes_skipped, starts_seen);
    $display("installs and discards since the last clear %0d %0d, counters change at +%0d",
             m_install_count, m_discard_count, discard_offset);
    if (errors == 0) begin
      $display("PASS eb_bunch_learn_tb");
    end else begin
      $display("FAIL eb_bunch_learn_tb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
