// Compressed readout events

// The scoreboard decodes every compressed event and holds it to the uncompressed records of its
// accept, then codes those records again and compares the bits. These tests bring the records,
// settings and stream conditions to it.
class eb_compress_test extends eb_test_base;
  localparam int ZS_NEVER = 16383;

  function new(eb_env env, string name);
    super.new(env, name);
  endfunction

  virtual task run();
    setup();
    body();
    drain();
    summary();
    if (env.sb.mismatches() == 0) check_results();
    finish_test();
  endtask

  // checks of what the stimulus reached, once every event has left
  virtual function void check_results();
  endfunction

  function bit [31:0] readout_word(int window, int pre, int latency, bit zs, bit compress);
    return 32'(window) | (32'(pre) << 4) | (32'(latency) << 8) | (32'(zs) << 16) |
        (32'(compress) << 17);
  endfunction

  // takes effect at the next orbit boundary
  task readout(int window, int pre, int latency, bit zs, bit compress);
    bit [31:0] value;
    env.write(REG_READOUT_CONFIG, readout_word(window, pre, latency, zs, compress));
    env.read(REG_READOUT_CONFIG, value);
    commit();
    run_crossings(knobs.orbit_length + 2);
  endtask

  task zs_threshold_all(int threshold);
    eb_axil_txn t;
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      t = env.axil.post_write(channel_address(g, WORD_ZS_THR), 32'(threshold));
    while (!t.done) env.wait_cycles(1);
  endtask

  task stall(bit on, bit exact);
    env.sink.stalled = on;
    if (exact || !on) eb_model_set_option(env.sb.model, OPT_STALL, int'(on));
  endtask

  function void summary();
    longint sent = env.sb.stat(STAT_COMP_BEATS);
    longint plain = env.sb.stat(STAT_COMP_PLAIN_BEATS);
    $display(
        "%s: %0d compressed events with records, %0d records in %0d bits, %0d record beats against %0d uncompressed, %0d ties, %0d verbatim",
        name, env.sb.stat(STAT_COMP_EVENTS), env.sb.stat(STAT_COMP_RECORDS), env.sb.stat(
        STAT_COMP_BITS), sent, plain, env.sb.stat(STAT_COMP_TIES), env.sb.stat(STAT_COMP_VERBATIM));
  endfunction

  function int compressed_events();
    int count = 0;
    foreach (env.events.events[i]) if (env.events.events[i].beats[1][48]) count++;
    return count;
  endfunction
endclass

// Every window with and without zero suppression, two accepts each, on random pulses
class eb_test_comp_windows extends eb_compress_test;
  function new(eb_env env);
    super.new(env, "comp_windows");
    min_events = 28;
  endfunction

  virtual task body();
    zs_threshold_all(knobs.pedestal + 300);
    knobs.pulse_per_mille = 30;
    knobs.pulse_saturated_per_mille = 100;
    for (int window = 1; window <= 7; window++) begin
      for (int zs = 0; zs < 2; zs++) begin
        readout(window, zs != 0 ? (window - 1) / 2 : window - 1, 16 + 8 * window, zs, 1);
        accept();
        run_crossings(4);
        accept();
        run_crossings(3);
      end
    end
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask

  virtual function void check_results();
    if (env.sb.stat(STAT_COMP_EVENTS) < 28)
      fail($sformatf(
           "%0d compressed events with records, 28 expected", env.sb.stat(STAT_COMP_EVENTS)));
  endfunction
endclass

// Software-masked channels and saturated pulses, whose flat tops give records at 16383
class eb_test_comp_masked_saturated extends eb_compress_test;
  function new(eb_env env);
    super.new(env, "comp_masked_saturated");
    min_events = 16;
  endfunction

  virtual task body();
    eb_axil_txn t;
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      if (g % 7 == 3) t = env.axil.post_write(channel_address(g, WORD_ALIGN), 32'h100);
    while (!t.done) env.wait_cycles(1);
    zs_threshold_all(knobs.pedestal + 200);
    knobs.pulse_per_mille = 60;
    knobs.pulse_saturated_per_mille = 600;
    for (int round = 0; round < 4; round++) begin
      bit zs = round % 2;
      int window = round < 2 ? 7 : 4;
      readout(window, window / 2, 24, zs, 1);
      repeat (4) begin
        accept();
        run_crossings(5 + $urandom_range(0, 6));
      end
    end
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask
endclass

// Raw codes set on single channels: steps of +16383 and -16383, full-scale swings that only the
// verbatim form carries, flat tops at 16383, swings of 1 that tie options 0 and 1, and swings
// of 2^k that make option k the shortest for k from 2 to 13.
class eb_test_comp_extremes extends eb_compress_test;
  localparam int STRETCH = 16;
  localparam int LEVEL = 100;

  function new(eb_env env);
    super.new(env, "comp_extremes");
    min_events = 8;
  endfunction

  // value of pattern p at step i of its stretch
  function int pattern_value(int p, int i);
    case (p)
      0: return i < STRETCH / 2 ? 0 : 16383;
      1: return i < STRETCH / 2 ? 16383 : 0;
      2: return i % 2 ? 16383 : 0;
      3: return 16383;
      4: return LEVEL + i % 2;
      5: return LEVEL;
      6: return LEVEL + (i % 2) * 2;
      default: return LEVEL + (i % 2) * (1 << (p - 5));
    endcase
  endfunction

  // patterns 7 to 18 are the swings of 2^2 to 2^13
  localparam int PATTERNS = 19;

  task one_event(int window, bit zs, int threshold);
    longint first;
    int central;
    zs_threshold_all(threshold);
    readout(window, window / 2, 16, zs, 1);
    first = quiet_seq(3);
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      int p = g % (PATTERNS + 3);
      if (p >= PATTERNS) continue;
      for (int i = 0; i < STRETCH; i++) env.fe.set_sample(g, first + i, pattern_value(p, i));
    end
    // the window sits in the middle of the stretch, so a crossing either way keeps it inside
    central = int'(first) + STRETCH / 2;
    wait_seq(central + 16);
    accept();
    run_crossings(STRETCH);
  endtask

  virtual task body();
    one_event(7, 0, ZS_NEVER);
    one_event(7, 1, 0);
    one_event(7, 1, ZS_NEVER);
    one_event(2, 0, 0);
    one_event(3, 1, 0);
    one_event(1, 0, 0);
    one_event(1, 1, ZS_NEVER);
    one_event(5, 0, 8000);
    run_crossings(10);
  endtask

  virtual function void check_results();
    if (env.sb.stat(STAT_COMP_VERBATIM) == 0) fail("no verbatim record");
    else if (env.sb.stat(STAT_COMP_TIES) == 0) fail("no record with a tie");
  endfunction
endclass

// Events without records in the compressed form: a zero-suppressed event in which no channel
// passes, overflow events of a held stream, and data-lost events after a reset
class eb_test_comp_empty extends eb_compress_test;
  function new(eb_env env);
    super.new(env, "comp_empty");
    min_events = 40;
  endfunction

  virtual task body();
    int data_lost = 0;
    int overflow = 0;
    int none_passed = 0;

    env.events.keep_events = 1;

    // no channel passes
    zs_threshold_all(ZS_NEVER);
    readout(4, 1, 30, 1, 1);
    accept();
    run_crossings(8);
    accept();
    run_crossings(8);

    // The held stream overflows at the 34th accept. Three crossings between accepts give the
    // copy engine time to take each one, which the exact overflow rules of the model count on.
    readout(5, 2, 40, 0, 1);
    drain();
    stall(1, 1);
    repeat (40) begin
      accept();
      run_crossings(3);
    end
    stall(0, 1);
    drain();

    // the first rows after reset are not written yet
    env.reset_edges = 4;
    env.wait_cycles(1);
    void'(env.axil.post_write(REG_ORBIT_LENGTH, 32'(knobs.orbit_length - 1)));
    void'(env.axil.post_write(REG_READOUT_CONFIG, readout_word(3, 1, 80, 0, 1)));
    void'(env.axil.post_write(REG_COMMIT, 1));
    while (eb_model_ports_closed(env.sb.model)) env.wait_cycles(1);
    run_crossings(20);
    synchronize();
    begin
      bit [31:0] value;
      int polls = 0;
      do begin
        run_crossings(1);
        env.read(REG_COMMIT, value);
        polls++;
      end while (value[0] && polls < 20);
    end
    accept();
    run_crossings(2);
    accept();
    program_channels();
    commit();
    wait_lock();
    drain();

    foreach (env.events.events[i]) begin
      bit [63:0] header = env.events.events[i].beats[1];
      if (!header[48]) continue;
      if (header[32]) overflow++;
      if (header[33]) data_lost++;
      if (header[36] && env.events.events[i].beats.size() == 3) none_passed++;
    end
    $display(
        "%s: compressed events without records: %0d zero-suppressed, %0d overflow, %0d data lost",
        name, none_passed, overflow, data_lost);
    if (env.sb.mismatches() != 0) return;
    if (none_passed == 0) fail("no compressed zero-suppressed event without records");
    else if (overflow == 0) fail("no compressed overflow event");
    else if (data_lost == 0) fail("no compressed data-lost event");
  endtask
endclass

// Compression turned on by a commit in the middle of a burst of accepts that the held stream
// turns partly into overflow runs, then off again under random backpressure. Every event must
// keep the form stamped on its accept, so the form changes once at each commit.
class eb_test_comp_commit_burst extends eb_compress_test;
  localparam int ORBIT = 160;

  function new(eb_env env);
    super.new(env, "comp_commit_burst");
    min_events = 60;
    // long enough for 40 accepts three crossings apart before the commit boundary
    knobs.orbit_length = ORBIT;
    env.fe.orbit_length = ORBIT;
  endfunction

  virtual task body();
    int changes = 0;
    int overflow_plain = 0;
    int overflow_compressed = 0;
    bit previous;

    knobs.pulse_per_mille = 20;
    readout(5, 2, 40, 0, 0);
    drain();
    env.events.keep_events = 1;
    env.events.events.delete();

    // The commit lands at the next crossing 0, 40 accepts after the stall starts. Three
    // crossings between accepts give the copy engine time to take each one, which the exact
    // overflow rules of the model count on.
    env.wait_front_end(ORBIT - 122, 0);
    env.write(REG_READOUT_CONFIG, readout_word(5, 2, 40, 0, 1));
    commit();
    stall(1, 1);
    repeat (60) begin
      accept();
      run_crossings(3);
    end
    stall(0, 1);

    // and off again while accepts arrive every few crossings
    knobs.tready_per_cent = 50;
    env.write(REG_READOUT_CONFIG, readout_word(5, 2, 40, 0, 0));
    commit();
    repeat (ORBIT / 3 + 4) begin
      accept();
      run_crossings(3);
    end
    knobs.tready_per_cent = 100;
    knobs.pulse_per_mille = 0;
    drain();

    foreach (env.events.events[i]) begin
      bit [63:0] header = env.events.events[i].beats[1];
      if (i > 0 && header[48] != previous) changes++;
      previous = header[48];
      if (header[32] && header[48]) overflow_compressed++;
      if (header[32] && !header[48]) overflow_plain++;
    end
    $display(
        "%s: %0d events, %0d form changes, overflow events %0d uncompressed and %0d compressed",
        name, env.events.events.size(), changes, overflow_plain, overflow_compressed);
    if (env.sb.mismatches() != 0) return;
    if (changes != 2)
      fail($sformatf("the form changed %0d times in accept order, expected 2", changes));
    else if (overflow_plain == 0 || overflow_compressed == 0)
      fail("the held burst did not overflow in both forms");
  endtask
endclass

// TREADY held low in the middle of events whose records are drawn at random over the full
// 14-bit range, so that many go verbatim
class eb_test_comp_stall_verbatim extends eb_compress_test;
  function new(eb_env env);
    super.new(env, "comp_stall_verbatim");
    min_events = 4;
  endfunction

  task hold_in_event(int cycles);
    int waited = 0;
    while ((env.events.current == null || env.events.current.beats.size() < 4) && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (env.events.current == null) begin
      fail("no event in flight to hold");
      return;
    end
    stall(1, 0);
    env.wait_cycles(cycles);
    stall(0, 0);
  endtask

  virtual task body();
    for (int zs = 0; zs < 2; zs++) begin
      readout(7, 3, 20, zs, 1);
      // the window reaches 23 crossings back
      knobs.random_codes = 1;
      run_crossings(30);
      accept();
      hold_in_event(300);
      run_crossings(2);
      accept();
      hold_in_event(45);
      knobs.random_codes = 0;
      drain();
    end
    if (env.sb.mismatches() == 0 && env.sb.stat(STAT_COMP_VERBATIM) == 0)
      fail("no verbatim record");
  endtask
endclass

// Reset in the middle of a compressed event, reset alone in mid-traffic, and a write and a read
// of READOUT_CONFIG with an accept in the first cycle after reset
class eb_test_comp_reset extends eb_test_random;
  localparam bit [31:0] COMPRESSED = 32'h0003_2813;  // window 3, pre 1, latency 40, zs

  function new(eb_env env);
    super.new(env);
    name = "comp_reset";
    min_events = 10;
  endfunction

  task compressed_readout();
    env.write(REG_READOUT_CONFIG, COMPRESSED);
    commit();
  endtask

  task wait_compressed_event();
    int waited = 0;
    while (waited < 30000 && !(env.events.current != null && env.events.current.beats.size() >= 3 &&
                               env.events.current.beats[1][48])) begin
      env.wait_cycles(1);
      waited++;
      check_stop();
    end
    if (waited >= 30000) fail("no compressed event in flight for the reset");
  endtask

  // The write and the read are posted in reset and wait for the first cycle after it.
  task reset_with_readout_access(int length);
    eb_axil_txn        w;
    eb_axil_txn        r;
    longint            first_open;
    bit         [31:0] value;
    knobs.axil_stagger = 0;
    env.reset_edges = length;
    env.wait_cycles(1);
    first_open = env.cycle + length + 2;
    w = env.axil.post_write(REG_READOUT_CONFIG, COMPRESSED);
    r = env.axil.post_read(REG_READOUT_CONFIG);
    env.strobes.request(STROBE_L1A);
    env.wait_cycles(length + 2);
    while (!w.done || !r.done) begin
      env.wait_cycles(1);
      check_stop();
    end
    if (env.last_l1a_cycle != first_open)
      fail(
          $sformatf(
          "accept driven at %0d, the first cycle after reset is %0d", env.last_l1a_cycle, first_open
          ));
    // the block may take the addresses in that cycle or later, never earlier
    if (w.aborted || r.aborted || w.aw_cycle < first_open || w.w_cycle < first_open ||
        r.ar_cycle < first_open)
      fail($sformatf(
           "READOUT_CONFIG access posted in reset: aborted %0d %0d, AW at %0d, W at %0d, AR at %0d, first cycle after reset %0d",
           w.aborted,
           r.aborted,
           w.aw_cycle,
           w.w_cycle,
           r.ar_cycle,
           first_open
           ));
    knobs.axil_stagger = 1;
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();
    env.read(REG_READOUT_CONFIG, value);
  endtask

  virtual task body();
    $display("%s: orbit %0d crossings, model orbit %0d", name, knobs.orbit_length,
             eb_model_orbit_length(env.sb.model));
    // the target load, which the large build drains without a backlog
    knobs.pulse_per_mille = 20;
    knobs.tready_per_cent = 80;
    knobs.accept_mean = 40;
    knobs.accept_min = 3;
    compressed_readout();
    knobs.accepts_on = 1;
    run_crossings(3 * knobs.orbit_length + 10);

    wait_compressed_event();
    reset_in_traffic(2, 1);
    compressed_readout();
    run_crossings(3 * knobs.orbit_length + 10);

    run_crossings($urandom_range(3, 20));
    reset_in_traffic(3, 0);
    compressed_readout();
    run_crossings(3 * knobs.orbit_length + 10);

    wait_compressed_event();
    reset_with_readout_access(1);
    run_crossings(3 * knobs.orbit_length + 10);

    knobs.accepts_on = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    $display("%s: %0d compressed events with records, %0d records", name, env.sb.stat(
             STAT_COMP_EVENTS), env.sb.stat(STAT_COMP_RECORDS));
    if (env.sb.mismatches() == 0 && env.sb.stat(STAT_COMP_EVENTS) == 0)
      fail("no compressed event with records");
  endtask
endclass

function automatic eb_test_base create_compress_test(string name, eb_env env);
  eb_test_comp_windows          windows;
  eb_test_comp_masked_saturated masked_saturated;
  eb_test_comp_extremes         extremes;
  eb_test_comp_empty            empty;
  eb_test_comp_commit_burst     commit_burst;
  eb_test_comp_stall_verbatim   stall_verbatim;
  eb_test_comp_reset            reset_test;
  case (name)
    "comp_windows": begin
      windows = new(env);
      return windows;
    end
    "comp_masked_saturated": begin
      masked_saturated = new(env);
      return masked_saturated;
    end
    "comp_extremes": begin
      extremes = new(env);
      return extremes;
    end
    "comp_empty": begin
      empty = new(env);
      return empty;
    end
    "comp_commit_burst": begin
      commit_burst = new(env);
      return commit_burst;
    end
    "comp_stall_verbatim": begin
      stall_verbatim = new(env);
      return stall_verbatim;
    end
    "comp_reset": begin
      reset_test = new(env);
      return reset_test;
    end
    default: return null;
  endcase
endfunction
