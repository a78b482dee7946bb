// Resets of one cycle with the units busy

// Learning on one channel other than 0, with rst_n low for one cycle while the engine collects
// and while it installs, then learning again from the reset state
class eb_test_learn_reset_one extends eb_test_bunch;
  int resets_done;

  function new(eb_env env);
    super.new(env, "learn_reset_one", 32);
    min_events = 2;
    learn_channels = '{9};
  endfunction

  // rst_n low in the cycle after phase 0 of crossing x of the orbit the gate started in
  task reset_in_orbit(int orbit, int x);
    bit [31:0] value;
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    start_learning(learn_channels, 1);
    boundaries(orbit);
    at_crossing(x);
    env.wait_axil_idle();
    env.reset(1);
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();
    at_crossing(8);
    read_learning();
    read_bunch(learn_channels);
    read_checked(REG_LEARN_CONFIG, value);
    read_checked(REG_LEARN_MASK, value);
    require(installs_read == 0, $sformatf("INSTALL_COUNT %0d after reset", installs_read));
    resets_done++;
  endtask

  virtual task body();
    // collecting in both orbits of the gate, installing in the orbit after it
    reset_in_orbit(0, 20);
    reset_in_orbit(1, 16);
    reset_in_orbit(2, 3);
    reset_in_orbit(2, 19);

    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    start_learning(learn_channels, 1);
    watch_orbits(3, learn_channels);
    mark_first_install();
    watch_orbits(2, learn_channels);
    require(installs_read >= 1, $sformatf("INSTALL_COUNT %0d after learning again", installs_read));
    learn(0, 1);
    pulses_and_accepts(2, 12);
    require(resets_done == 4, $sformatf("%0d of 4 resets done", resets_done));
  endtask
endclass

// One-cycle resets at several points of full traffic: learning, test pulses, compressed
// readout with accepts and back-pressure, the spy armed, a commit pending and the oversampled
// input mode. Each reset has a write, a read and an accept waiting for the first cycle after it.
class eb_test_reset_one_traffic extends eb_test_random;
  localparam bit [15:0] INPUT_MODE = 16'h008C;
  localparam bit [31:0] COMPRESSED = 32'h0003_2813;  // window 3, pre 1, latency 40, zs
  localparam int LEARN_CHANNEL = 9;

  int compressed_in_flight;
  int learning_busy;
  int commit_pending;
  int resets_done;

  function new(eb_env env);
    super.new(env);
    name = "reset_one_traffic";
    min_events = 10;
    knobs.orbit_length = 40;
    env.fe.orbit_length = 40;
    env.fe.oversampled = 1;

    // late lane 7 or 8 cycles behind its on-time lane
    for (int s = 0; s + 1 < knobs.num_slices; s += 2) begin
      int on_time = $urandom_range(0, 6);
      env.fe.lanes[s].skew   = on_time;
      env.fe.lanes[s+1].skew = on_time + 7 + $urandom_range(0, 1);
    end
  endfunction

  task configure();
    env.write(INPUT_MODE, 32'd1);
    env.write(REG_READOUT_CONFIG, COMPRESSED);
    env.write(REG_SPY_CONFIG, 32'h0503);
    env.write(REG_TP_CONFIG, 32'd17 | (32'd2 << 16));
    env.write(REG_TP_REPEAT, 32'd3 | (32'd1 << 16));
    env.write(REG_LEARN_MASK, 32'(1) << LEARN_CHANNEL);
    env.write(REG_LEARN_CONFIG, 32'h101);
    commit();
  endtask

  function bit compressed_event_out();
    return env.events.current != null && env.events.current.beats.size() >= 3 &&
        env.events.current.beats[1][48];
  endfunction

  // Every unit busy, a commit left pending at the start of an orbit and the spy armed, then
  // rst_n low for one cycle while a compressed event leaves, from crossing "from" of that orbit
  // on and before its end. Accepts from crossing "from" of the orbit before, one latency
  // earlier, put events on the stream there.
  task reset_one(int orbits, int from);
    bit [31:0] value;
    run_crossings(orbits * knobs.orbit_length);
    while (eb_model_crossing(env.sb.model) != from) run_crossings(1);
    repeat (5) begin
      accept();
      run_crossings(2);
    end
    env.strobes.request(STROBE_TP);
    while (eb_model_crossing(env.sb.model) != 1) run_crossings(1);
    env.write(REG_VETO, 32'd1);
    env.write(REG_COMMIT, 32'd1);
    env.write(REG_COMMAND, 32'h4);
    env.read(REG_COMMIT, value);
    if (value[0]) commit_pending++;
    env.read(REG_LEARN_STATUS, value);
    if (value[1:0] != 0) learning_busy++;
    while (eb_model_crossing(env.sb.model) < from) run_crossings(1);
    while (!compressed_event_out() && eb_model_crossing(
        env.sb.model
    ) < knobs.orbit_length - 2) begin
      env.wait_cycles(1);
      check_stop();
    end
    if (compressed_event_out()) compressed_in_flight++;
    $display("%s: rst_n low for one cycle in crossing %0d, learning status %08x", name,
             eb_model_crossing(env.sb.model), value);
    reset_in_traffic(1, 1);
    resets_done++;

    // the reset values, then the settings again
    env.read(INPUT_MODE, value);
    env.read(REG_READOUT_CONFIG, value);
    env.read(REG_LEARN_CONFIG, value);
    env.read(REG_LEARN_STATUS, value);
    env.read(REG_VETO, value);
    configure();
  endtask

  virtual task body();
    bit [31:0] value;
    // the load that the large build drains without a backlog
    knobs.pulse_per_mille = 20;
    knobs.accepts_on = 1;
    knobs.accept_mean = 40;
    knobs.accept_min = 3;
    knobs.tready_per_cent = 80;
    configure();
    reset_one(1, 4);
    reset_one(2, 20);
    reset_one(3, 12);
    reset_one(2, 8);
    run_crossings(3 * knobs.orbit_length);
    knobs.accepts_on = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    env.read(REG_LEARN_STATUS, value);
    $display(
        "%s: %0d one-cycle resets, a compressed event in flight at %0d, learning busy at %0d, a commit pending at %0d, %0d compressed events",
        name, resets_done, compressed_in_flight, learning_busy, commit_pending, env.sb.stat(
        STAT_COMP_EVENTS));
    if (compressed_in_flight < resets_done)
      fail($sformatf(
           "a compressed event in flight at %0d of %0d resets", compressed_in_flight, resets_done));
    if (learning_busy == 0) fail("learning idle at every reset");
    if (commit_pending == 0) fail("no reset with a commit pending");
    if (env.sb.stat(STAT_COMP_EVENTS) == 0) fail("no compressed event with records");
  endtask
endclass

function automatic eb_test_base create_reset_one_test(string name, eb_env env);
  eb_test_learn_reset_one   learn_reset_one;
  eb_test_reset_one_traffic reset_one_traffic;
  case (name)
    "learn_reset_one": begin
      learn_reset_one = new(env);
      return learn_reset_one;
    end
    "reset_one_traffic": begin
      reset_one_traffic = new(env);
      return reset_one_traffic;
    end
    default: return null;
  endcase
endfunction
