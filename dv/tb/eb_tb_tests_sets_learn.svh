// Coefficient sets: installed bits and learning around set coefficients, the settled flag and
// the set map, and the set field of events next to overwritten pipeline rows

class eb_test_sets_learn extends eb_test_bunch;
  eb_set_tracker tracker;

  function new(eb_env env, string name, int orbit_length);
    super.new(env, name, orbit_length);
    tracker = new(env);
  endfunction

  virtual task run();
    tracker.start();
    setup();
    body();
    require(tracker.verdict() == "", tracker.verdict());
    $display(
        "%s: %0d reads checked (%0d of BUNCH, %0d of LEARN_STATUS while idle), %0d crossings of the testbench positions compared with the model, %0d differ; %s",
        name, checked_reads, bunch_reads_checked, idle_status_checked, tracker.crossings_compared,
        tracker.disagreements,
        missing == "" ? "every requirement of the test met so far" : {"requirement not met: ", missing});
    finish_bunch();
  endtask

  // crossings x of the orbit with x % period >= filled are empty
  task write_pattern(int period, int filled);
    for (int w = 0; w * 32 < knobs.orbit_length; w++) begin
      bit [31:0] word = '0;
      for (int b = 0; b < 32; b++) begin
        int x = 32 * w + b;
        if (x < knobs.orbit_length) word[b] = x % period >= filled;
      end
      env.write(REG_BUNCH_PATTERN + 16'(4 * w), word);
      tracker.pattern_written(w, word);
    end
  endtask

  task write_limits(int l1, int l2, int l3);
    bit [31:0] word = limits_word(l1, l2, l3);
    env.write(REG_SET_LIMITS, word);
    tracker.limits_written(word);
  endtask

  // a filter of the channel's energy scale, different for every set and variant
  function void set_filter(int k, int variant, output int a[5]);
    a = env.fe.coefficients;
    a[0] = a[0] - 12 * k + 3 * variant;
    a[1] = a[1] + 5 * k;
    a[3] = a[3] + 7 * k - 2 * variant;
    a[4] = a[4] - 4 * k + variant;
  endfunction

  task write_set(int g, int k, int a[5]);
    env.write(set_address(g, k, SET_WORD_COEF01), 32'(a[0] & 'h3FF) | (32'(a[1] & 'h3FF) << 16));
    env.write(set_address(g, k, SET_WORD_COEF23), 32'(a[2] & 'h3FF) | (32'(a[3] & 'h3FF) << 16));
    env.write(set_address(g, k, SET_WORD_COEF4), 32'(a[4] & 'h3FF));
  endtask

  task write_sets(int g, int variant);
    int a[5];
    for (int k = 1; k < 4; k++) begin
      set_filter(k, variant, a);
      write_set(g, k, a);
    end
  endtask

  task fill_table(int g, int value);
    table_address(g, 0, 1);
    for (int x = 0; x < knobs.orbit_length; x++) table_write(value);
  endtask

  // LEARN_STATUS checked in full by the model: collecting, install orbit, settled, channel, orbit;
  // status is the value that the model expects
  task read_status(output bit [31:0] status);
    bit [31:0] value;
    read_checked(REG_LEARN_STATUS, value, 32'h0FFF_FF07);
    status = env.sb.last_expected;
    $display(
        "%s @%0d: LEARN_STATUS %08x, model %08x (collecting %0d, install orbit %0d, settled %0d, channel %0d, orbit %0d)",
        name, env.cycle, value, status, status[0], status[1], status[2], status[15:8],
        status[27:16]);
  endtask

  // BUNCH of channel g with its installed bit checked; the model must expect the given bit
  task expect_installed(int g, bit installed, string when);
    bit [31:0] value;
    read_checked(channel_address(g, WORD_BUNCH), value, 32'h100);
    require(env.sb.last_expected[BUNCH_INSTALLED] == installed, $sformatf(
            "%s: the model expects BUNCH.installed %0d on channel %0d, the test is written for %0d",
            when,
            env.sb.last_expected[BUNCH_INSTALLED],
            g,
            installed
            ));
  endtask

  // LEARN_STATUS, the counters and STICKY; installs_read and discards_read take the values that
  // the model expects, so the requirements of a test follow the specification
  task read_counts();
    bit [31:0] value;
    read_checked(REG_LEARN_STATUS, value);
    read_checked(REG_INSTALL_COUNT, value);
    installs_read = int'(env.sb.last_expected);
    read_checked(REG_DISCARD_COUNT, value);
    discards_read = int'(env.sb.last_expected);
    read_checked(REG_STICKY, value, 32'h80);
  endtask

  task watch(int n, int channels[$]);
    repeat (n) begin
      at_crossing(8);
      read_counts();
      read_bunch(channels);
    end
  endtask

  // returns in crossing 8 of the first install orbit seen within the given number of orbits
  task find_install_orbit(int orbits, string when);
    bit [31:0] status;
    for (int i = 0; i < orbits; i++) begin
      at_crossing(8);
      read_status(status);
      if (status[1]) return;
    end
    require(0, $sformatf("%s: no install orbit within %0d orbits", when, orbits));
  endtask
endclass

// R22: a commit of sets 1 to 3 alone on a channel that is installed and applying, while another
// channel learns
class eb_test_sets_setup_installed extends eb_test_sets_learn;
  int target = 8;
  int learner = 23;
  int table_value = -1500;

  function new(eb_env env);
    super.new(env, "sets_setup_installed", 40);
    min_events = 8;
    learn_channels = '{learner};
  endfunction

  virtual task body();
    int        watched         [$] = '{target, learner};
    int        discards_before;
    int        installs_before;
    int        a               [5];
    bit [31:0] status;

    // trains and limits in force before any install, sets 1 to 3 on both channels
    write_pattern(10, 8);
    write_limits(2, 4, 6);
    write_sets(target, 0);
    write_sets(learner, 0);
    commit();
    next_boundary();

    // a table that lifts every crossing of target, so each event and frame shows the correction
    fill_table(target, table_value);
    bunch_word(target, 1, 1);
    bunch_word(learner, 1);
    commit();
    next_boundary();
    at_crossing(8);
    expect_installed(target, 1, "after the install command");
    mark_first_install();
    pulses_and_accepts(2, 12);

    // learner gates in orbits 0 and 1 and installs in 2; the sets of target change at the start
    // of orbit 1
    start_learning(learn_channels, 1);
    at_crossing(8);
    read_counts();
    discards_before = discards_read;
    installs_before = installs_read;
    write_sets(target, 1);
    commit();
    at_crossing(8);
    expect_installed(target, 0, "after a commit of sets 1 to 3 of an installed channel");
    read_status(status);
    require(status[0], "the gate of the learning channel stopped at the commit of another channel");
    read_counts();
    require(discards_read == discards_before, $sformatf(
            "DISCARD_COUNT %0d after a set commit on a channel that does not learn, %0d before",
            discards_read,
            discards_before
            ));
    watch(3, watched);
    require(installs_read > installs_before, $sformatf(
            "INSTALL_COUNT %0d: the learning channel did not install", installs_read));
    accept();
    pulses_and_accepts(3, 15);

    // the values in force committed again with the install armed: nothing changes, so the bit sets
    write_sets(target, 1);
    bunch_word(target, 1, 1);
    commit();
    at_crossing(8);
    expect_installed(target, 1, "after a commit of the set values in force with the install armed");
    pulses_and_accepts(2, 15);

    // a4 of set 3 alone
    set_filter(3, 2, a);
    env.write(set_address(target, 3, SET_WORD_COEF4), 32'(a[4] & 'h3FF));
    commit();
    at_crossing(8);
    expect_installed(target, 0, "after a commit of a4 of set 3");
    read_counts();

    // sets of the learning channel itself in the first orbit of its gate discard that gate
    discards_before = discards_read;
    for (int i = 0; i < 4; i++) begin
      read_status(status);
      if (status[0] && status[27:16] == 0) break;
      at_crossing(8);
    end
    require(status[0] && status[27:16] == 0, "no first gate orbit of the learning channel found");
    write_sets(learner, 2);
    commit();
    at_crossing(8);
    read_counts();
    require(discards_read > discards_before, $sformatf(
            "DISCARD_COUNT %0d after a set commit on the learning channel in mid-gate, %0d before",
            discards_read,
            discards_before
            ));
    watch(1, watched);
    learn(0, 1);
    pulses_and_accepts(3, 12);
  endtask
endclass

// R20: with a nonzero limit a gate starts only where the positions are settled. A realigning
// BCR, a pattern without empty crossings, a limits commit and pattern commits with and without
// a limit, each against LEARN_STATUS, the counters and the installed bits
class eb_test_sets_settle_gate extends eb_test_sets_learn;
  int installed_channel = 50;

  function new(eb_env env);
    super.new(env, "sets_settle_gate", 40);
    min_events = 6;
    learn_channels = '{5, 17, 33};
  endfunction

  // an installed channel outside the mask, so that a restart has a bit to clear
  task install_by_command();
    bunch_word(installed_channel, 1, 1);
    commit();
    at_crossing(8);
    expect_installed(installed_channel, 1, "after the install command");
  endtask

  virtual task body();
    bit [31:0] status;
    int        discards_before;
    int        installs_before;
    int        unsettled;
    int        watched         [$] = '{5, 17, 33, 50};

    write_pattern(10, 8);
    write_limits(2, 4, 6);
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    fill_table(installed_channel, -200);

    // a realigning BCR in the first gate orbit: no gate at the realigned boundary, then one at the
    // next, which is settled
    start_learning(learn_channels, 1);
    at_crossing(8);
    read_status(status);
    require(status[0], "no gate collects after learning started");
    read_counts();
    discards_before = discards_read;
    realign(20);
    at_crossing(8);
    read_status(status);
    require(
        !status[0] && !status[2], $sformatf(
        "LEARN_STATUS %08x expected by the model after a realigning BCR: a gate or settled", status
        ));
    read_counts();
    require(discards_read > discards_before, "the realigning BCR discarded no gate");
    at_crossing(8);
    read_status(status);
    require(
        status[0] && status[2], $sformatf(
        "LEARN_STATUS %08x expected by the model one orbit after the BCR: no settled gate", status
        ));
    mark_first_install();

    // no empty crossing: the positions climb for 255 crossings before a gate may start
    write_pattern(1, 1);
    commit();
    unsettled = 0;
    for (int i = 0; i < 10; i++) begin
      at_crossing(8);
      read_status(status);
      read_counts();
      read_bunch(watched);
      if (status[0] && status[2]) break;
      if (!status[0] && !status[2]) unsettled++;
    end
    require(unsettled >= 6 && status[0] && status[2], $sformatf(
            "%0d orbits without a gate and unsettled after a pattern without empty crossings, then LEARN_STATUS %08x",
            unsettled,
            status
            ));
    accept();

    // a limits commit at the boundary that ends an install orbit: the install and the gate
    // begun with it are discarded, every installed bit clears, and a gate starts there
    install_by_command();
    find_install_orbit(8, "before the limits commit");
    read_counts();
    discards_before = discards_read;
    write_limits(3, 4, 6);
    commit();
    at_crossing(8);
    read_counts();
    require(discards_read == discards_before + 2, $sformatf(
            "DISCARD_COUNT %0d after a limits commit at the end of an install orbit, %0d before",
            discards_read,
            discards_before
            ));
    expect_installed(installed_channel, 0, "after a limits commit");
    read_bunch(watched);
    read_status(status);
    require(status[0] && status[2], $sformatf(
            "LEARN_STATUS %08x expected by the model after a limits commit: no gate", status));
    accept();

    // a pattern commit with a limit at the end of an install orbit: the same discards and clears,
    // and no gate before the next, settled, boundary
    install_by_command();
    find_install_orbit(8, "before the pattern commit");
    read_counts();
    discards_before = discards_read;
    write_pattern(10, 7);
    commit();
    at_crossing(8);
    read_counts();
    require(discards_read == discards_before + 2, $sformatf(
            "DISCARD_COUNT %0d after a pattern commit with a limit at the end of an install orbit, %0d before",
            discards_read,
            discards_before
            ));
    expect_installed(installed_channel, 0, "after a pattern commit with a limit");
    read_status(status);
    require(!status[0] && !status[2], $sformatf(
            "LEARN_STATUS %08x expected by the model at a pattern commit with a limit", status));
    at_crossing(8);
    read_status(status);
    require(status[0] && status[2], $sformatf(
            "LEARN_STATUS %08x expected by the model one orbit after the pattern commit", status));

    // every limit zero, then a pattern commit in an install orbit restarts nothing
    write_limits(0, 0, 0);
    commit();
    at_crossing(8);
    install_by_command();
    find_install_orbit(8, "before the pattern commit without limits");
    read_counts();
    discards_before = discards_read;
    installs_before = installs_read;
    write_pattern(10, 8);
    commit();
    at_crossing(8);
    read_counts();
    require(discards_read == discards_before, $sformatf(
            "DISCARD_COUNT %0d after a pattern commit with every limit zero, %0d before",
            discards_read,
            discards_before
            ));
    require(installs_read == installs_before + 1, $sformatf(
            "INSTALL_COUNT %0d after a pattern commit with every limit zero ended an install orbit, %0d before",
            installs_read,
            installs_before
            ));
    expect_installed(installed_channel, 1, "after a pattern commit with every limit zero");
    read_status(status);
    watch(2, watched);
    learn(0, 1);
    pulses_and_accepts(3, 12);
  endtask
endclass

// The set field of event headers: central crossings in every set, zero-suppressed events
// without records, and a stalled stream that lets the windows of queued accepts be overwritten
class eb_test_sets_ring_overwrite extends eb_test_sets_learn;
  localparam int LATENCY = 40;
  int events_checked;
  int sets_seen[4];
  int suppressed_empty;
  int data_lost;
  int lost_after_intact;
  int overwritten_after_copy;

  function new(eb_env env);
    super.new(env, "sets_ring_overwrite", 40);
    min_events = 40;
    knobs.train_on = 0;
    env.fe.train_changed();
  endfunction

  task zs_threshold_all(int value);
    eb_axil_txn t;
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      t = env.axil.post_write(channel_address(g, WORD_ZS_THR), 32'(value));
    while (!t.done) env.wait_cycles(1);
  endtask

  // set field against the crossing of each accept, which the testbench tracks itself
  function void check_events();
    eb_event_record previous;
    while (env.events.events.size() != 0) begin
      eb_event_record        record = env.events.events.pop_front();
      bit             [63:0] first = record.beats[0];
      bit             [63:0] second = record.beats[1];
      bit             [ 7:0] flags = second[39:32];
      int                    number = int'(first[39:16]);
      int                    field = int'(second[29:28]);
      int                    expected;
      longint                central;
      bit                    empty = flags[5];
      if (number >= tracker.accept_seq.size()) begin
        env.sb.error($sformatf("event %0d", number), "an accept tracked by the testbench", "none");
        continue;
      end
      central  = tracker.accept_seq[number] - LATENCY;
      expected = empty ? 0 : tracker.set_of(central);
      events_checked++;
      if (expected < 0)
        env.sb.error($sformatf("event %0d, central crossing seq %0d", number, central),
                     "a set known to the testbench", "none");
      else if (field != expected)
        env.sb.error($sformatf(
                     "set field of event %0d (flags %02x, central crossing seq %0d, position %0d)",
                     number,
                     flags,
                     central,
                     tracker.position_of(
                         central
                     )
                     ), $sformatf("%0d", expected), $sformatf("%0d", field));
      if (!empty && record.beats.size() > 3 && expected >= 0) sets_seen[expected]++;
      if (flags[4] && !empty && record.beats.size() == 3) suppressed_empty++;
      if (flags[1]) begin
        longint first_seq = tracker.seq_at_cycle(record.first_cycle);
        data_lost++;
        $display("%s: event %0d data lost, oldest row %0d crossings old at its first beat", name,
                 number, first_seq - (central - 2));
        if (previous != null && !previous.beats[1][33] && !previous.beats[1][37])
          lost_after_intact++;
      end else if (!empty && record.beats.size() > 3) begin
        longint first_seq = tracker.seq_at_cycle(record.first_cycle);
        int overwriting = tracker.set_of(central + 128);
        $display(
            "%s: event %0d with records, set %0d, oldest row %0d crossings old at its first beat",
            name, number, field, first_seq - (central - 2));
        // the central row was written again, by a crossing of another set, before the header left
        if (first_seq > central + 128 && overwriting >= 0 && overwriting != expected)
          overwritten_after_copy++;
      end
      previous = record;
    end
  endfunction

  virtual task body();
    int first_channel[$] = '{0};
    env.events.keep_events = 1;
    write_pattern(10, 8);
    write_limits(2, 4, 6);
    commit();
    boundaries(3);

    // central crossings over a whole train and its gap
    repeat (14) begin
      accept();
      run_crossings(1);
    end
    run_crossings(60);

    // zero suppression with no sample above threshold and no pulse: events without records
    zs_threshold_all(16383);
    env.write(REG_READOUT_CONFIG, 32'd5 | (32'd2 << 4) | (32'(LATENCY) << 8) | (32'd1 << 16));
    commit();
    next_boundary();
    run_crossings(LATENCY + 8);
    repeat (12) begin
      accept();
      run_crossings(2);
    end
    run_crossings(60);
    zs_threshold_all(0);
    env.write(REG_READOUT_CONFIG, 32'd5 | (32'd2 << 4) | (32'(LATENCY) << 8));
    commit();
    next_boundary();
    run_crossings(4);

    // The stream is held while 30 accepts arrive in consecutive crossings. The output stage and
    // the descriptor slots copy the first 17, the queue keeps the others, and once the stream
    // moves they are taken one an event apart, each older than the one before, until their
    // oldest rows have been overwritten.
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
    repeat (30) begin
      accept();
      run_crossings(1);
    end
    run_crossings(knobs.num_slices == 4 ? 34 : 20);
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
    wait_stream_idle(3000);

    at_crossing(8);
    read_counts();
    read_bunch(first_channel);
    drain();
    check_events();
    $display(
        "%s: %0d events checked, records with sets 0 1 2 3: %0d %0d %0d %0d, %0d zero-suppressed without records, %0d data lost, %0d of them right after an event with records, %0d left after their central row was written again by another set",
        name, events_checked, sets_seen[0], sets_seen[1], sets_seen[2], sets_seen[3],
        suppressed_empty, data_lost, lost_after_intact, overwritten_after_copy);
    foreach (sets_seen[k])
      require(sets_seen[k] > 0, $sformatf("no event with records had set %0d", k));
    require(suppressed_empty >= 3, $sformatf(
            "%0d zero-suppressed events without records", suppressed_empty));
    require(data_lost > 0, "no event lost its window while the stream was held");
    require(lost_after_intact > 0, "no data-lost event followed one with records");
    require(overwritten_after_copy > 0,
            "no event left after its central row was written again by a crossing of another set");
  endtask
endclass

function automatic eb_test_base create_sets_learn_test(string name, eb_env env);
  eb_test_sets_setup_installed setup_installed;
  eb_test_sets_settle_gate     settle_gate;
  eb_test_sets_ring_overwrite  ring_overwrite;
  case (name)
    "sets_setup_installed": begin
      setup_installed = new(env);
      return setup_installed;
    end
    "sets_settle_gate": begin
      settle_gate = new(env);
      return settle_gate;
    end
    "sets_ring_overwrite": begin
      ring_overwrite = new(env);
      return ring_overwrite;
    end
    default: return null;
  endcase
endfunction
