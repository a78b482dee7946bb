// Directed overflow tests: the stream held with the queue full, then runs and lost accepts

class eb_expected_event;
  int    ecr;
  int    number;
  bit    test_pulse;
  int    window;
  int    pre;
  int    latency;
  bit    zs;
  bit    accept_lost;
  bit    overflow_known;
  bit    overflow;
  string what;
endclass

// Keeps its own list of the events every accept must give, from the strobes it sends and the
// settings it commits, and compares the stream with it after the model has checked each event.
class eb_overflow_test extends eb_test_base;
  localparam int DESCRIPTOR_SLOTS = 16;
  localparam int QUEUE_ENTRIES = 16;
  // the output stage, the descriptor slots and the queue, from an idle readout
  localparam int HELD_ACCEPTS = 1 + DESCRIPTOR_SLOTS + QUEUE_ENTRIES;
  localparam int FILL_ACCEPTS = HELD_ACCEPTS + 4;
  localparam bit [15:0] LOST_COUNT_REG = 16'h002C;

  eb_expected_event expected          [$];
  int               ecr_count;
  int               next_number;
  int               accepts_sent;
  int               accepts_lost;
  bit               lost_pending;
  bit               overflow_known;
  bit               overflow_expected;
  int               window                 = 5;
  int               pre                    = 2;
  int               latency                = 40;
  bit               zs;
  bit               sticky_lost;
  int               checks_failed;
  string            first_check;

  function new(eb_env env, string name);
    super.new(env, name);
    min_events = 40;
  endfunction

  // Lost accepts show only when a later event skips their numbers, so the stream is left
  // to go quiet instead of waiting for every accept, and accepts that never left fail here.
  virtual task run();
    env.events.keep_events = 1;
    prepare();
    body();
    release_stall();
    wait_quiet(3000);
    env.wait_axil_idle();
    check_events();
    check_counters();
    env.sb.finish();
    check(eb_model_events_pending(env.sb.model) == 0, $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)));
    report();
  endtask

  // Settings written before the first commit
  virtual task program_readout();
  endtask

  task prepare();
    bit [31:0] value;
    env.reset(6);
    program_globals();
    program_readout();
    program_channels();
    commit();
    synchronize();
    wait_lock();
    check_stop();
    env.read(REG_COMMIT, value);
    if (value[0]) check(0, "COMMIT.pending is still set after the set-up commit");
  endtask

  function void check(bit condition, string text);
    if (condition) return;
    checks_failed++;
    if (first_check == "") first_check = text;
    if (checks_failed <= 20) $display("check failed @%0d: %s", env.cycle, text);
    failure = $sformatf("%0d own checks failed, first: %s", checks_failed, first_check);
  endfunction

  // Stamped values of a READOUT_CONFIG word after the clamping rules
  function void stamp(bit [31:0] raw);
    window = raw[2:0] == 0 ? 1 : int'(raw[2:0]);
    pre = int'(raw[6:4]) > window - 1 ? window - 1 : int'(raw[6:4]);
    latency = int'(raw[14:8]);
    if (latency < 16) latency = 16;
    if (latency > 80) latency = 80;
    zs = raw[16];
  endfunction

  // Bookkeeping of every accept and ECR in the order the block sees them
  function void note_ecr();
    ecr_count   = (ecr_count + 1) % 256;
    next_number = 0;
  endfunction

  function void note_accept(bit test_pulse, string what, bit lost = 0);
    eb_expected_event e;
    accepts_sent++;
    if (lost) begin
      accepts_lost++;
      lost_pending = 1;
      sticky_lost  = 1;
      next_number  = (next_number + 1) % (1 << 24);
      return;
    end
    e = new;
    e.ecr = ecr_count;
    e.number = next_number;
    e.test_pulse = test_pulse;
    e.window = window;
    e.pre = pre;
    e.latency = latency;
    e.zs = zs;
    e.accept_lost = lost_pending;
    e.overflow_known = overflow_known;
    e.overflow = overflow_expected;
    e.what = what;
    expected.push_back(e);
    lost_pending = 0;
    next_number  = (next_number + 1) % (1 << 24);
  endfunction

  // Strobes on the next edge, booked as the block takes them (ECR before the accept)
  task strobe(int strobes, string what = "", bit lost = 0);
    env.strobes.request(strobes);
    env.wait_cycles(1);
    if ((strobes & STROBE_ECR) != 0) note_ecr();
    if ((strobes & STROBE_L1A) != 0) note_accept(0, what, lost);
  endtask

  task strobe_at(int crossing, int phase, int strobes, string what = "", bit lost = 0);
    int seen_crossing;
    int seen_phase;
    env.wait_front_end(crossing, phase);
    strobe(strobes, what, lost);
    seen_crossing = eb_model_crossing(env.sb.model);
    seen_phase = eb_model_phase(env.sb.model);
    check(seen_crossing == crossing && seen_phase == phase, $sformatf(
          "strobe meant for crossing %0d phase %0d came in crossing %0d phase %0d",
          crossing,
          phase,
          seen_crossing,
          seen_phase
          ));
  endtask

  // Waits until no beat has moved for the given cycles, counted from now at the earliest
  task wait_quiet(int quiet_cycles);
    longint since = env.cycle;
    forever begin
      longint last = env.events.last_beat_cycle > since ? env.events.last_beat_cycle : since;
      if (env.cycle - last >= quiet_cycles && env.events.current == null) break;
      env.wait_cycles(15);
      check_stop();
    end
  endtask

  task stall();
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
  endtask

  task release_stall();
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
  endtask

  // Fills the output stage, the descriptor slots and the queue with the stream held, and
  // opens the first run with the last accepts. Three crossings between accepts leave the copy engine ample time
  // to take each one. Where exactly the first overflow falls is the subject of overflow_fill,
  // so the other tests leave it open and only count on it falling inside the fill.
  task fill_queue(int accepts = FILL_ACCEPTS, bit exact = 0);
    longint beats = env.sink.beat_count;
    for (int i = 0; i < accepts; i++) begin
      overflow_known = exact;
      overflow_expected = i >= HELD_ACCEPTS;
      strobe(STROBE_L1A, $sformatf("fill %0d", i));
      run_crossings(3);
    end
    run_crossings(40);
    check(env.sink.beat_count == beats, "a beat left while TREADY was held low");
    overflow_known = 1;
    overflow_expected = 1;
  endtask

  task commit_readout(bit [31:0] raw);
    env.write(REG_READOUT_CONFIG, raw);
    commit();
  endtask

  task check_commit_done();
    bit [31:0] value;
    env.read(REG_COMMIT, value);
    check(!value[0], "COMMIT.pending still set after the boundary the commit was due at");
  endtask

  function void check_events();
    int count = env.events.events.size();
    int flagged = 0;
    int flags_expected = 0;
    int wrong = 0;
    check(count == expected.size(), $sformatf(
          "%0d events for %0d accepts sent and %0d of them lost by the rules",
          count,
          accepts_sent,
          accepts_lost
          ));
    for (int i = 0; i < count && i < expected.size(); i++) begin
      eb_event_record r = env.events.events[i];
      eb_expected_event e = expected[i];
      bit [63:0] b0 = r.beats[0];
      bit [63:0] b1 = r.beats.size() > 1 ? r.beats[1] : 64'h0;
      bit [7:0] flags = b1[39:32];
      string want = $sformatf(
          "ECR %0d event %0d tp %0d W %0d P %0d L %0d zs %0d lost-flag %0d%s",
          e.ecr,
          e.number,
          e.test_pulse,
          e.window,
          e.pre,
          e.latency,
          e.zs,
          e.accept_lost,
          e.overflow_known ? $sformatf(
              " overflow %0d", e.overflow
          ) : ""
      );
      string seen = $sformatf(
          "ECR %0d event %0d tp %0d W %0d P %0d L %0d zs %0d lost-flag %0d overflow %0d",
          b0[47:40],
          b0[39:16],
          flags[3],
          b1[55:53],
          b1[52:50],
          b1[47:40],
          b1[49],
          flags[2],
          flags[0]
      );
      bit same = int'(b0[47:40]) == e.ecr && int'(b0[39:16]) == e.number &&
          flags[3] == e.test_pulse && int'(b1[55:53]) == e.window && int'(b1[52:50]) == e.pre &&
          int'(b1[47:40]) == e.latency && b1[49] == e.zs && flags[2] == e.accept_lost &&
          (!e.overflow_known || flags[0] == e.overflow);
      check(same, $sformatf(
            "event %0d in stream order (%s): expected %s, seen %s", i, e.what, want, seen));
      if (!same) wrong++;
      if (wrong == 5) break;
    end
    foreach (env.events.events[i]) begin
      if (env.events.events[i].beats.size() > 1 && env.events.events[i].beats[1][34]) flagged++;
    end
    foreach (expected[i]) if (expected[i].accept_lost) flags_expected++;
    check(flagged == flags_expected, $sformatf(
          "%0d events carry the accept-lost flag, %0d expected", flagged, flags_expected));
    check(eb_model_stat(env.sb.model, STAT_ACCEPTS) == longint'(accepts_sent), $sformatf(
          "the test sent %0d accepts by its own count and the model took %0d",
          accepts_sent,
          eb_model_stat(
              env.sb.model, STAT_ACCEPTS
          )
          ));
  endfunction

  // The readout counters against the events seen, once the stream is quiet
  task check_counters();
    bit [31:0] value;
    int overflow = 0, data_lost = 0;
    foreach (env.events.events[i]) begin
      if (env.events.events[i].beats.size() < 2) continue;
      if (env.events.events[i].beats[1][32]) overflow++;
      if (env.events.events[i].beats[1][33]) data_lost++;
    end
    env.read(REG_EVENT_COUNT, value);
    check(value == env.events.events.size(), $sformatf(
          "EVENT_COUNT %0d after %0d events", value, env.events.events.size()));
    env.read(REG_OVERFLOW_COUNT, value);
    check(value == overflow, $sformatf(
          "OVERFLOW_COUNT %0d after %0d overflow events", value, overflow));
    env.read(REG_DATA_LOST_COUNT, value);
    check(value == data_lost, $sformatf(
          "DATA_LOST_COUNT %0d after %0d data-lost events", value, data_lost));
    env.read(LOST_COUNT_REG, value);
    check(value == accepts_lost, $sformatf(
          "LOST_COUNT %0d after %0d lost accepts", value, accepts_lost));
    env.read(REG_STICKY, value);
    check(value[2] == (overflow > 0), $sformatf(
          "STICKY.overflow %0d after %0d overflow events", value[2], overflow));
    check(value[3] == sticky_lost, $sformatf(
          "STICKY.accept_lost %0d, expected %0d (%0d accepts lost)",
          value[3],
          sticky_lost,
          accepts_lost
          ));
  endtask
endclass

// With the stream held from an idle readout, the output stage, the 16 descriptor slots and
// the 16 queue entries take exactly the first 33 accepts and the 34th overflows, again after
// a drain
class eb_test_overflow_fill extends eb_overflow_test;
  function new(eb_env env);
    super.new(env, "overflow_fill");
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 5;
    for (int round = 0; round < 2; round++) begin
      stall();
      fill_queue(HELD_ACCEPTS + 8, 1);
      release_stall();
      wait_quiet(3000);
    end
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Test-pulse and physics accepts alternating with the queue full: 24 test-pulse accepts,
// each between physics accepts, open 49 runs and lose nothing
class eb_test_overflow_alternate extends eb_overflow_test;
  localparam int TP_CROSSING = 10;
  localparam int TP_DELAY = 3;
  localparam int TP_PULSES = 12;

  function new(eb_env env);
    super.new(env, "overflow_alternate");
  endfunction

  virtual task program_readout();
    env.write(REG_TP_CONFIG, 32'(TP_CROSSING) | (32'(TP_DELAY) << 16));
    env.write(REG_TP_REPEAT, 32'(TP_PULSES) | (32'd1 << 16));
  endtask

  // One orbit of the sequence: the internal accept at crossing 13, a physics accept after it,
  // and in some orbits a physics accept in the very cycle of the internal one
  task alternate(int k, bit second);
    string tag = $sformatf("%s sequence, pulse %0d", second ? "second" : "first", k);
    if (k % 4 == 2) begin
      strobe_at(TP_CROSSING + TP_DELAY, 0, STROBE_L1A, {tag, ", physics in the same cycle"});
      note_accept(1, {tag, ", test pulse"});
    end else begin
      env.wait_front_end(TP_CROSSING + TP_DELAY + 2, 0);
      note_accept(1, {tag, ", test pulse"});
    end
    // a request while the sequence runs is ignored
    if (k == 5) strobe_at(30, 0, STROBE_TP);
    strobe_at(40, 7, STROBE_L1A, {tag, ", physics"});
  endtask

  virtual task body();
    knobs.pulse_per_mille = 5;
    stall();
    fill_queue();

    // first sequence by the strobe, the second by COMMAND.tp after the first has ended
    strobe_at(30, 0, STROBE_TP);
    for (int k = 0; k < TP_PULSES; k++) alternate(k, 0);
    env.wait_front_end(45, 0);
    env.write(REG_COMMAND, 32'h1);
    for (int k = 0; k < TP_PULSES; k++) alternate(k, 1);
    run_crossings(4);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// An open run, then 256 ECRs bring the ECR count back to the run's own: the next accept
// starts a run of its own with event number 0
class eb_test_overflow_ecr_wrap extends eb_overflow_test;
  function new(eb_env env);
    super.new(env, "overflow_ecr_wrap");
  endfunction

  task check_event_number();
    bit [31:0] value;
    env.read(REG_EVENT_NUMBER, value);
    check(value == {8'(ecr_count), 24'(next_number)}, $sformatf(
          "EVENT_NUMBER %08x, expected ECR %0d and next event %0d", value, ecr_count, next_number));
  endtask

  virtual task body();
    knobs.pulse_per_mille = 5;
    stall();
    fill_queue();
    for (int i = 0; i < 3; i++) begin
      strobe(STROBE_L1A, $sformatf("run of ECR 0, accept %0d", i));
      run_crossings(1);
    end

    // 256 ECRs, most on consecutive edges
    for (int i = 0; i < 256; i++) begin
      strobe(STROBE_ECR);
      if (i >= 200) env.wait_cycles(2);
    end
    run_crossings(1);
    check_event_number();
    for (int i = 0; i < 3; i++) begin
      strobe(STROBE_L1A, $sformatf("after the first wrap, accept %0d", i));
      env.wait_cycles(7);
    end

    // again, with the accept in the cycle of the 256th ECR
    for (int i = 0; i < 255; i++) strobe(STROBE_ECR);
    strobe(STROBE_ECR | STROBE_L1A, "after the second wrap, with the ECR");
    strobe(STROBE_L1A, "after the second wrap, next accept");
    run_crossings(2);
    check_event_number();
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Readout settings committed and ECRs while runs wait: each accept keeps the settings of
// the crossing it arrived in and its own number
class eb_test_overflow_commit extends eb_overflow_test;
  // window 3, pre 1, latency 60, zero suppression
  localparam bit [31:0] SETTINGS_NEW = 32'h1_3C13;
  // window 0, pre 3 and latency 10 act as window 1, pre 0, latency 16, with zero suppression
  localparam bit [31:0] SETTINGS_CLAMPED = 32'h1_0A30;

  function new(eb_env env);
    super.new(env, "overflow_commit");
    zs_threshold = 400;
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 5;
    stall();
    fill_queue();

    env.wait_front_end(20, 0);
    commit_readout(SETTINGS_NEW);
    strobe_at(40, 0, STROBE_L1A, "old settings");
    strobe_at(knobs.orbit_length - 1, 14, STROBE_L1A, "old settings, last cycle of the orbit");
    stamp(SETTINGS_NEW);
    strobe_at(0, 0, STROBE_L1A, "new settings, first cycle of the commit crossing");
    strobe_at(5, 3, STROBE_L1A, "new settings");
    check_commit_done();
    strobe_at(10, 0, STROBE_ECR);
    strobe_at(12, 0, STROBE_L1A, "new settings after an ECR");
    strobe_at(14, 0, STROBE_L1A, "new settings after an ECR, second");
    strobe_at(20, 5, STROBE_ECR | STROBE_L1A, "ECR and accept in one cycle");

    // clamped settings, with an ECR and an accept in the commit cycle
    env.wait_front_end(30, 0);
    commit_readout(SETTINGS_CLAMPED);
    strobe_at(knobs.orbit_length - 1, 14, STROBE_L1A, "before the second commit");
    stamp(SETTINGS_CLAMPED);
    strobe_at(0, 0, STROBE_ECR | STROBE_L1A, "second commit crossing, with an ECR");
    strobe_at(1, 0, STROBE_L1A, "after the second commit");
    check_commit_done();
    run_crossings(4);

    // queued again once the stream has drained
    release_stall();
    overflow_known = 1;
    overflow_expected = 0;
    wait_quiet(3000);
    strobe(STROBE_L1A, "queued after the drain");
    run_crossings(30);
    strobe(STROBE_L1A, "queued after the drain, second");
    run_crossings(30);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// 64 runs waiting: accepts that can be counted in the newest run still are, and the next
// change loses its accept and every accept after it until a run has left
class eb_test_overflow_limit extends eb_overflow_test;
  // window 5, pre 2, latency 80, and the same with latency 100 written
  localparam bit [31:0] SETTINGS = 32'h5025;
  localparam bit [31:0] SETTINGS_SAME_STAMP = 32'h6425;
  localparam int TP_CROSSING = 10;
  localparam int TP_DELAY = 3;

  function new(eb_env env);
    super.new(env, "overflow_limit");
  endfunction

  virtual task program_readout();
    env.write(REG_READOUT_CONFIG, SETTINGS);
    env.write(REG_TP_CONFIG, 32'(TP_CROSSING) | (32'(TP_DELAY) << 16));
    env.write(REG_IRQ_ENABLE, 32'h1C);
    env.write(REG_BUSY_CONFIG, 32'h1F_FFFF);
    stamp(SETTINGS);
  endtask

  task check_sticky(bit accept_lost, string when);
    bit [31:0] value;
    env.read(REG_STICKY, value);
    check(value[3] == accept_lost, $sformatf("STICKY.accept_lost %0d %s", value[3], when));
  endtask

  // busy follows the run FIFO alone with these thresholds
  task check_busy(bit level, string when);
    check(env.port.busy === level, $sformatf("busy %b %s", env.port.busy, when));
  endtask

  virtual task body();
    knobs.pulse_per_mille = 5;
    check_busy(0, "before any accept");
    stall();
    fill_queue();
    check_busy(1, "with the first run waiting");

    // runs 2 to 64, one per ECR
    for (int k = 1; k < 64; k++) begin
      if (k % 2 == 1) begin
        strobe(STROBE_ECR);
        env.wait_cycles(2);
        strobe(STROBE_L1A, $sformatf("opens run %0d", k + 1));
      end else begin
        strobe(STROBE_ECR | STROBE_L1A, $sformatf("opens run %0d with its ECR", k + 1));
      end
      env.wait_cycles(4);
    end
    check_sticky(0, "with 64 runs waiting and nothing lost");

    // counted in run 64
    strobe(STROBE_L1A, "counted in run 64");
    env.wait_cycles(1);
    strobe(STROBE_L1A, "counted in run 64, next cycle but one");

    // a commit that leaves the stamped settings as they are does not start a run
    env.wait_front_end(20, 0);
    commit_readout(SETTINGS_SAME_STAMP);
    env.wait_front_end(3, 0);
    check_commit_done();
    strobe(STROBE_L1A, "counted in run 64 after a commit of the same stamped settings");

    // a test-pulse accept is lost, and the physics accept after it cannot join run 64
    strobe_at(30, 0, STROBE_TP);
    env.wait_front_end(TP_CROSSING + TP_DELAY + 1, 0);
    note_accept(1, "test pulse", 1);
    strobe_at(20, 0, STROBE_L1A, "after the lost test pulse", 1);
    strobe(STROBE_ECR | STROBE_L1A, "", 1);
    run_crossings(1);
    strobe(STROBE_L1A, "", 1);
    run_crossings(2);
    check_sticky(1, "after accepts were lost");
    check_busy(1, "with 64 runs waiting");

    // The flag of the next event comes from a pending bit of its own, so clearing the
    // sticky flag first must not take it away.
    env.write(REG_STICKY, 32'h8);
    sticky_lost = 0;
    check_sticky(0, "after the clear");

    // the next accept that is queued carries the flag and the next number
    release_stall();
    overflow_known = 1;
    overflow_expected = 0;
    wait_quiet(3000);
    check_busy(0, "once every run has left");
    strobe(STROBE_L1A, "first queued after the lost accepts");
    run_crossings(30);
    strobe(STROBE_L1A, "queued, no flag");
    run_crossings(30);
    knobs.pulse_per_mille = 0;
  endtask
endclass

function automatic eb_test_base create_overflow_test(string name, eb_env env);
  eb_test_overflow_fill      fill;
  eb_test_overflow_alternate alternate;
  eb_test_overflow_ecr_wrap  ecr_wrap;
  eb_test_overflow_commit    commit;
  eb_test_overflow_limit     limit;
  case (name)
    "overflow_fill": begin
      fill = new(env);
      return fill;
    end
    "overflow_alternate": begin
      alternate = new(env);
      return alternate;
    end
    "overflow_ecr_wrap": begin
      ecr_wrap = new(env);
      return ecr_wrap;
    end
    "overflow_commit": begin
      commit = new(env);
      return commit;
    end
    "overflow_limit": begin
      limit = new(env);
      return limit;
    end
    default: return null;
  endcase
endfunction
