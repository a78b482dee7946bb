// Tests, selected by +TEST=<name>

class eb_test_base;
  eb_env   env;
  eb_knobs knobs;
  string   name;
  int      min_events     = 1;
  int      crossings      = 200;
  int      drain_limit    = 400000;  // cycles
  string   failure;

  // per-channel settings written by program_channels
  int      peak_threshold = 40;
  int      range_mid      = 2000;
  int      range_high     = 30000;
  int      cal_offset     = 0;
  int      cal_slope      = 8;
  int      noise_cut      = 2;
  int      zs_threshold   = 0;
  int      sat_low        = 100;
  int      sat_high       = 1500;

  function new(eb_env env, string name);
    this.env   = env;
    this.knobs = env.knobs;
    this.name  = name;
    env.test   = this;
    void'($value$plusargs("CROSSINGS=%d", crossings));
  endfunction

  virtual task run();
    setup();
    body();
    finish_test();
  endtask

  virtual task body();
  endtask

  // Steps shared by the tests
  task check_stop();
    if (env.stop_reason != "") fail(env.stop_reason);
    if (!env.fe.tables_ok) fail($sformatf("pulse tables not found in %s", knobs.pulse_dir));
  endtask

  task run_crossings(int n);
    repeat (n) begin
      env.wait_cycles(15);
      check_stop();
    end
  endtask

  task accept();
    env.strobes.request(STROBE_L1A);
  endtask

  function bit [31:0] coef01();
    return 32'(env.fe.coefficients[0] & 'h3FF) | (32'(env.fe.coefficients[1] & 'h3FF) << 16);
  endfunction

  function bit [31:0] coef23();
    return 32'(env.fe.coefficients[2] & 'h3FF) | (32'(env.fe.coefficients[3] & 'h3FF) << 16);
  endfunction

  function bit [31:0] coef4();
    return 32'(env.fe.coefficients[4] & 'h3FF) | (32'(env.fe.drop) << 16);
  endfunction

  // posts the writes of one channel block and returns the last
  function eb_axil_txn post_channel(int g);
    eb_axil_txn t;
    void'(env.axil.post_write(channel_address(g, WORD_COEF01), coef01()));
    void'(env.axil.post_write(channel_address(g, WORD_COEF23), coef23()));
    void'(env.axil.post_write(channel_address(g, WORD_COEF4), coef4()));
    void'(env.axil.post_write(channel_address(g, WORD_PEAK_THR), 32'(peak_threshold)));
    void'(env.axil.post_write(
        channel_address(g, WORD_RANGE_THR), 32'(range_mid) | (32'(range_high) << 16)
    ));
    void'(env.axil.post_write(
        channel_address(g, WORD_CAL), 32'(cal_offset & 'hFFFF) | (32'(cal_slope) << 16)
    ));
    void'(env.axil.post_write(channel_address(g, WORD_NOISE_CUT), 32'(noise_cut)));
    void'(env.axil.post_write(
        channel_address(g, WORD_SAT_THR), 32'(sat_low & 'h3FFF) | (32'(sat_high & 'h3FFF) << 16)
    ));
    void'(env.axil.post_write(channel_address(g, WORD_ZS_THR), 32'(zs_threshold)));
    t = env.axil.post_write(channel_address(g, WORD_PED_LOAD),
                            32'(env.fe.lanes[g/15].pedestal[g%15]));
    return t;
  endfunction

  task program_channels();
    eb_axil_txn t;
    for (int g = 0; g < 15 * knobs.num_slices; g++) t = post_channel(g);
    while (!t.done) env.wait_cycles(1);
  endtask

  task program_globals();
    env.write(REG_ORBIT_LENGTH, 32'(knobs.orbit_length - 1));
  endtask

  task commit();
    env.write(REG_COMMIT, 1);
  endtask

  // first BCR, aligned with the front end so that its markers sit at crossing 0
  task synchronize();
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(2);
  endtask

  task wait_lock();
    bit [31:0] value;
    int waited = 0;
    while (waited < 4 * knobs.orbit_length + 8) begin
      int locked = 1;
      for (int s = 0; s < knobs.num_slices; s++)
      if (eb_model_lane_state(env.sb.model, s) != 2) locked = 0;
      if (locked) break;
      run_crossings(1);
      waited++;
    end
    run_crossings(2);
    for (int s = 0; s < knobs.num_slices; s++) env.read(lane_address(s, WORD_LANE_STATUS), value);
    env.read(REG_STATUS, value);
  endtask

  task setup();
    env.reset(6);
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();
    check_stop();
  endtask

  task wait_stream_idle(int quiet_cycles);
    while (env.cycle - env.events.last_beat_cycle < quiet_cycles || env.events.beat_count == 0) begin
      env.wait_cycles(15);
      check_stop();
    end
  endtask

  // Waits until every accept has left as an event
  task drain();
    int waited = 0;
    if (env.sink.stalled || knobs.tready_per_cent == 0) begin
      env.sink.stalled = 0;
      eb_model_set_option(env.sb.model, OPT_STALL, 0);
      if (knobs.tready_per_cent == 0) knobs.tready_per_cent = 100;
    end
    env.wait_axil_idle();
    while (eb_model_events_pending(
        env.sb.model
    ) > 0 && waited < drain_limit) begin
      env.wait_cycles(15);
      waited += 15;
      check_stop();
    end
    if (eb_model_events_pending(env.sb.model) > 0)
      fail($sformatf(
          "%0d events still pending %0d cycles into the drain",
          eb_model_events_pending(env.sb.model),
          waited
      ));
    env.wait_cycles(200);
  endtask

  function void fail(string reason);
    failure = reason;
    report();
  endfunction

  function void report();
    longint events = env.sb.stat(STAT_EVENTS);
    $display(
        "summary %s: %0d cycles, %0d frames (%0d valid, %0d with an identification), %0d lane words, %0d events (%0d overflow, %0d data lost), %0d accepts (%0d lost), %0d commits, %0d AXI transfers, %0d identifications, %0d objects, %0d parity and %0d lane errors, %0d timing notes",
        name, env.cycle, env.frames.frames, env.frames.valid_frames, env.frames.frames_with_id,
        env.frames.lane_words, events, env.sb.stat(STAT_EVENTS_OVERFLOW), env.sb.stat(
        STAT_EVENTS_DATA_LOST), env.sb.stat(STAT_ACCEPTS), env.sb.stat(STAT_ACCEPTS_LOST),
        env.sb.stat(STAT_COMMITS), env.axil.completed, env.sb.stat(STAT_IDS), env.sb.stat(
        STAT_OBJECTS), env.sb.stat(STAT_PARITY_ERRORS), env.sb.stat(STAT_LANE_ERRORS), env.sb.stat(
        STAT_AMBIGUOUS));
    if (failure == "") begin
      if (env.sb.mismatches() != 0)
        failure = $sformatf("%0d mismatches, first: %s", env.sb.mismatches(), env.sb.first_error);
      else if (env.frames.valid_frames == 0) failure = "no valid frame compared";
      else if (events < min_events)
        failure = $sformatf("%0d events compared, at least %0d expected", events, min_events);
    end
    if (failure == "") begin
      $display("PASS %s", name);
      $finish;
    end else begin
      $display("FAIL %s: %s", name, failure);
      $fatal(1, "test failed");
    end
  endfunction

  // status a settled readout fixes exactly
  task read_readout_status();
    bit [31:0] value;
    env.read(REG_EVENT_COUNT, value);
    env.read(REG_OVERFLOW_COUNT, value);
    env.read(REG_DATA_LOST_COUNT, value);
    env.read(REG_EVENT_NUMBER, value);
    env.read(REG_STICKY, value);
  endtask

  task finish_test();
    drain();
    read_readout_status();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    report();
  endtask

  // Helpers for directed pulses
  function longint next_seq();
    return env.fe.next_seq();
  endfunction

  // a crossing seq a few crossings ahead whose crossing number is not near the orbit wrap
  function longint quiet_seq(int ahead);
    longint s = env.fe.seq + ahead;
    int c = int'((env.fe.crossing + ahead) % knobs.orbit_length);
    if (c < 6 || c > knobs.orbit_length - 8) s += 14;
    return s;
  endfunction

  task wait_seq(longint s);
    while (env.fe.seq < s) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // wait until a word of channel g has just arrived and the next one is far away
  task wait_channel_gap(int g);
    int c = g % 15;
    int skew = env.fe.lanes[g/15].skew;
    do env.wait_cycles(1); while (((env.fe.phase - c - skew) % 15 + 15) % 15 != 4);
  endtask

  // clears every flagged channel by its own CH_STATUS write, timed between its words,
  // then the lane flags
  task clear_channel_flags();
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      if (!eb_model_channel_flag(env.sb.model, g)) continue;
      wait_channel_gap(g);
      env.write(channel_address(g, WORD_CH_STATUS), 1);
    end
    for (int s = 0; s < knobs.num_slices; s++) env.write(lane_address(s, WORD_LANE_STICKY), 1);
  endtask
endclass

// Program, synchronize, lock, then pulses and a few accepts with every frame word checked
class eb_test_smoke extends eb_test_base;
  function new(eb_env env);
    super.new(env, "smoke");
    min_events = 8;
  endfunction

  virtual task body();
    bit [31:0] value;
    env.read(REG_ID, value);
    env.read(REG_ORBIT_LENGTH, value);
    env.read(channel_address(1, WORD_COEF01), value);
    knobs.pulse_per_mille = 20;
    knobs.pulse_saturated_per_mille = 50;
    run_crossings(40);
    for (int i = 0; i < 8; i++) begin
      accept();
      run_crossings(12 + $urandom_range(0, 20));
    end
    knobs.pulse_per_mille = 0;
    run_crossings(20);
  endtask
endclass

// Random traffic with backpressure, parity errors, lane loss, ECRs and a reset in mid-traffic
class eb_test_random extends eb_test_base;
  eb_traffic      traffic = new;
  eb_status_reads status;

  function new(eb_env env);
    super.new(env, "random");
    crossings = 3000;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    min_events = 10;
    // orbit length and lane skews apply from the first setup on
    if (!traffic.randomize()) $fatal(1, "traffic constraints cannot be met");
    knobs.orbit_length  = traffic.orbit_length;
    env.fe.orbit_length = traffic.orbit_length;
    foreach (env.fe.lanes[s]) begin
      env.fe.lanes[s].skew = traffic.skew[s];
      env.cov.sample_lane(traffic.skew[s]);
    end
  endfunction

  task lane_loss();
    int s = $urandom_range(0, knobs.num_slices - 1);
    env.fe.lanes[s].lost = 1;
    run_crossings(knobs.orbit_length / 2 + $urandom_range(0, knobs.orbit_length));
    env.fe.lanes[s].lost = 0;
  endtask

  task clear_flags();
    clear_channel_flags();
  endtask

  // Reset of the given length. With access, a write, a read and an accept are posted at once
  // and wait for the first cycle after reset, two cycles after rst_n rises.
  task reset_in_traffic(int length = 5, bit access = 1);
    eb_axil_txn w;
    eb_axil_txn r;
    longint     first_open;
    knobs.axil_stagger = 0;
    env.reset_edges = length;
    env.wait_cycles(1);
    first_open = env.cycle + length + 2;
    if (access) begin
      w = env.axil.post_write(REG_IRQ_ENABLE, 32'h7F);
      r = env.axil.post_read(REG_ORBIT_LENGTH);
      env.strobes.request(STROBE_L1A);
    end
    env.wait_cycles(length + 2);
    if (access) begin
      while (!w.done || !r.done) begin
        env.wait_cycles(1);
        check_stop();
      end
      if (env.last_l1a_cycle != first_open)
        fail($sformatf("accept driven at %0d, the first cycle after reset is %0d",
                       env.last_l1a_cycle, first_open));
      if (w.aborted || r.aborted || w.aw_cycle < first_open || w.w_cycle < first_open ||
          r.ar_cycle < first_open)
        fail($sformatf("access posted in reset: aborted %0d %0d, AW at %0d, W at %0d, AR at %0d, ports open at %0d",
                       w.aborted, r.aborted, w.aw_cycle, w.w_cycle, r.ar_cycle, first_open));
    end
    knobs.axil_stagger = 1;
    program_globals();
    program_channels();
    if (status != null) status.program_busy();
    commit();
    synchronize();
    wait_lock();
  endtask

  virtual task body();
    int done = 0;
    int reset_at = crossings / 2 + $urandom_range(0, crossings / 4);
    bit reset_done = 0;
    traffic.apply(knobs);
    status = new(this);
    status.program_busy();
    commit();
    $display(
        "traffic: orbit %0d crossings, TREADY %0d%%, accepts every %0d crossings (minimum %0d), ECR %0d per mille, pulses %0d per mille (%0d saturated), parity errors %0d per million",
        traffic.orbit_length, traffic.tready_per_cent, traffic.accept_mean, traffic.accept_min,
        traffic.ecr_per_mille, traffic.pulse_per_mille, traffic.pulse_saturated_per_mille,
        traffic.parity_per_million);
    knobs.accepts_on = 1;
    while (done < crossings) begin
      int step = 50 + $urandom_range(0, 100);
      run_crossings(step);
      done += step;
      case ($urandom_range(
          0, 5
      ))
        0: lane_loss();
        1: clear_flags();
        2: begin
          bit [31:0] value;
          env.read(REG_EVENT_NUMBER, value);
          env.read(REG_STICKY, value);
        end
        default: ;
      endcase
      status.step();
      if (!reset_done && done >= reset_at) begin
        reset_in_traffic();
        reset_done = 1;
      end
    end
    knobs.accepts_on = 0;
    knobs.parity_per_million = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    status.require(1, 1, 0, 1);
  endtask
endclass

// Resets of one to five cycles at random points of traffic, alone or followed by an access and an
// accept in the first cycle after them
class eb_test_reset extends eb_test_random;
  function new(eb_env env);
    super.new(env);
    name = "reset";
    crossings = 1200;
    void'($value$plusargs("CROSSINGS=%d", crossings));
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 10;
    knobs.accepts_on = 1;
    knobs.accept_mean = 10;
    knobs.tready_per_cent = 70;
    for (int i = 0; i < 5; i++) begin
      run_crossings(crossings / 6 + $urandom_range(0, 40));
      reset_in_traffic(i == 0 ? 5 : i, i % 2 == 0);
    end
    run_crossings(crossings / 6);
    knobs.accepts_on = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask
endclass

// Flat-topped pulse with two equal filter outputs, on symmetric coefficients
class eb_test_flat_top extends eb_test_base;
  function new(eb_env env);
    super.new(env, "flat_top");
    min_events = 4;
  endfunction

  virtual task body();
    // symmetric filter on the first channel of every slice
    for (int s = 0; s < knobs.num_slices; s++) begin
      env.write(channel_address(15 * s, WORD_COEF01), 32'd20 | (32'd60 << 16));
      env.write(channel_address(15 * s, WORD_COEF23), 32'd100 | (32'd60 << 16));
      env.write(channel_address(15 * s, WORD_COEF4), 32'd20 | (32'd4 << 16));
    end
    commit();
    run_crossings(knobs.orbit_length + 2);
    for (int i = 0; i < 6; i++) begin
      longint s0 = quiet_seq(6);
      int top = 800 + 700 * i;
      for (int s = 0; s < knobs.num_slices; s++) begin
        int g = 15 * s;
        int ped = env.fe.lanes[s].pedestal[0];
        env.fe.set_sample(g, s0, ped + top / 4);
        env.fe.set_sample(g, s0 + 1, ped + top);
        env.fe.set_sample(g, s0 + 2, ped + top);
        env.fe.set_sample(g, s0 + 3, ped + top / 4);
        // the same on a matched-filter channel, where the flat top is not symmetric
        env.fe.set_sample(g + 1, s0, ped + top / 4);
        env.fe.set_sample(g + 1, s0 + 1, ped + top);
        env.fe.set_sample(g + 1, s0 + 2, ped + top);
        env.fe.set_sample(g + 1, s0 + 3, ped + top / 4);
      end
      wait_seq(s0 + 4);
      run_crossings(10);
      accept();
      run_crossings(4);
    end
  endtask
endclass

// Saturation in the first unmasked crossing after reset and lock, and around the orbit wrap
class eb_test_sat_edges extends eb_test_base;
  function new(eb_env env);
    super.new(env, "sat_edges");
    min_events = 4;
  endfunction

  function void saturate(int g, longint first, int count);
    for (int i = 0; i < count; i++) env.fe.set_sample(g, first + i, 16383);
  endfunction

  virtual task body();
    longint wrap;
    // the orbit wrap, once with the first saturated sample in the last crossing and once in
    // crossing 0, with high and low thresholds met and missed
    for (int k = 0; k < 4; k++) begin
      wrap = env.fe.seq + (knobs.orbit_length - env.fe.crossing);
      while (wrap - env.fe.seq < 8) wrap += knobs.orbit_length;
      for (int s = 0; s < knobs.num_slices; s++) begin
        int g = 15 * s + k;
        int ped = env.fe.lanes[s].pedestal[k];
        longint first = wrap - 1 + (k % 2);
        env.fe.set_sample(g, first - 2, ped + (k < 2 ? 3000 : 50));
        env.fe.set_sample(g, first - 1, ped + (k < 2 ? 9000 : 50));
        saturate(g, first, 2 + s % 2);
      end
      wait_seq(wrap + 4);
      accept();
      run_crossings(12);
    end
  endtask

  // saturated samples in the very first crossing the lanes deliver unmasked
  virtual task run();
    env.reset(6);
    program_globals();
    program_channels();
    commit();
    synchronize();
    // the second marker locks the lanes in front-end crossing 0 of the next orbit
    begin
      longint locked = env.fe.seq + knobs.orbit_length;
      for (int s = 0; s < knobs.num_slices; s++)
      for (int c = 1; c < 15; c += 4) saturate(15 * s + c, locked, 2);
      wait_lock();
      wait_seq(locked + 41);
      accept();
      run_crossings(6);
    end
    body();
    finish_test();
  endtask
endclass

// Pulses in adjacent crossings of one channel and of neighbouring channels, at several vetoes
class eb_test_adjacent extends eb_test_base;
  function new(eb_env env);
    super.new(env, "adjacent");
    min_events = 6;
  endfunction

  virtual task body();
    for (int veto = 0; veto < 4; veto++) begin
      env.write(REG_VETO, 32'(veto));
      commit();
      run_crossings(knobs.orbit_length + 2);
      for (int rep = 0; rep < 2; rep++) begin
        longint s0 = quiet_seq(4);
        for (int g = 0; g < 15 * knobs.num_slices; g += 3) begin
          int amplitude = 1000 + 300 * (g % 7);
          env.fe.add_pulse(g, s0, $urandom_range(0, 99), amplitude);
          env.fe.add_pulse(g, s0 + 1, $urandom_range(0, 99), amplitude * (2 + rep) / 2);
          if (g % 2 == 0) env.fe.add_pulse(g, s0 + 2, $urandom_range(0, 99), amplitude / 2);
          env.fe.add_pulse(g + 1, s0 + 1, $urandom_range(0, 99), amplitude);
        end
        wait_seq(s0 + 6);
        run_crossings(6);
        accept();
        run_crossings(3);
      end
    end
  endtask
endclass

// A parity error at each of the five filter positions of a pulse, then the unmask after a clear
class eb_test_parity_fir extends eb_test_base;
  function new(eb_env env);
    super.new(env, "parity_fir");
    min_events = 5;
  endfunction

  virtual task body();
    for (int position = -2; position <= 2; position++) begin
      longint s0 = quiet_seq(5);
      for (int s = 0; s < knobs.num_slices; s++) begin
        int c = (position + 2) * 3;
        int g = 15 * s + c;
        // the pulse peaks at s0 + 1
        env.fe.add_pulse(g, s0, 60, 3000);
        env.fe.lanes[s].inject_parity(s0 + 1 + position, c);
        env.cov.sample_parity(c, position);
        // an unflagged neighbour for comparison
        env.fe.add_pulse(g + 1, s0, 60, 3000);
      end
      wait_seq(s0 + 8);
      run_crossings(4);
      accept();
      run_crossings(8);

      // clear every slice but the last by CH_STATUS, away from their words, and then the
      // last one, now the only flagged channel, by COMMAND
      for (int s = 0; s < knobs.num_slices - 1; s++) begin
        wait_channel_gap(15 * s + (position + 2) * 3);
        env.write(channel_address(15 * s + (position + 2) * 3, WORD_CH_STATUS), 1);
      end
      wait_channel_gap(15 * (knobs.num_slices - 1) + (position + 2) * 3);
      env.write(REG_COMMAND, 32'h8);
      run_crossings(2);
      s0 = quiet_seq(4);
      for (int s = 0; s < knobs.num_slices; s++)
      env.fe.add_pulse(15 * s + (position + 2) * 3, s0, 60, 2500);
      wait_seq(s0 + 8);
      run_crossings(4);
      accept();
      run_crossings(6);
    end
  endtask
endclass

// Register writes landing mid-orbit during a burst of accepts
class eb_test_write_burst extends eb_test_base;
  function new(eb_env env);
    super.new(env, "write_burst");
    min_events = 30;
  endfunction

  virtual task body();
    bit [31:0] value;
    knobs.pulse_per_mille = 20;
    knobs.tready_per_cent = 60;
    run_crossings(10);
    for (int burst = 0; burst < 3; burst++) begin
      // accepts three crossings apart, with shadow and live writes in between
      for (int i = 0; i < 12; i++) begin
        accept();
        if (i == 3)
          void'(env.axil.post_write(
              REG_READOUT_CONFIG,
              32'(1 + burst * 3) | (32'(burst) << 4) |
                                              (32'(20 + 10 * burst) << 8) | (32'(burst % 2) << 16)
          ));
        if (i == 4) void'(env.axil.post_write(channel_address(5, WORD_PEAK_THR), 32'(60 + burst)));
        if (i == 5) void'(env.axil.post_write(REG_COMMIT, 1));
        if (i == 6) void'(env.axil.post_write(REG_IRQ_ENABLE, 32'h1F));
        if (i == 7) void'(env.axil.post_read(REG_COMMIT));
        if (i == 8) void'(env.axil.post_write(channel_address(7, WORD_ZS_THR), 32'(150 + burst)));
        run_crossings(3);
      end
      env.read(REG_READOUT_CONFIG, value);
      run_crossings(knobs.orbit_length);
    end
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Coefficient, pedestal and threshold commits in mid-pulse
class eb_test_commit_pulse extends eb_test_base;
  function new(eb_env env);
    super.new(env, "commit_pulse");
    min_events = 4;
  endfunction

  virtual task body();
    for (int round = 0; round < 4; round++) begin
      longint boundary;
      eb_axil_txn t;
      // new coefficients, pedestal load and peak threshold on every other channel
      for (int g = 0; g < 15 * knobs.num_slices; g += 2) begin
        void'(env.axil.post_write(
            channel_address(
                g, WORD_COEF01
            ),
            32'(env.fe.coefficients[0] + round) | (32'(env.fe.coefficients[1] - round) << 16)
        ));
        void'(env.axil.post_write(
            channel_address(
                g, WORD_COEF4
            ),
            32'(env.fe.coefficients[4] + 3) | (32'(env.fe.drop + round % 2) << 16)
        ));
        void'(env.axil.post_write(
            channel_address(
                g, WORD_PED_LOAD
            ),
            32'(env.fe.lanes[g/15].pedestal[g%15] + 5 * round - 8)
        ));
        t = env.axil.post_write(channel_address(g, WORD_PEAK_THR), 32'(30 + 20 * round));
      end
      while (!t.done) env.wait_cycles(1);
      commit();
      boundary = env.fe.seq + (knobs.orbit_length - env.fe.crossing);
      if (boundary - env.fe.seq < 5) boundary += knobs.orbit_length;
      // pulses peaking from four crossings before the boundary to two after it
      for (int g = 0; g < 15 * knobs.num_slices; g++)
      env.fe.add_pulse(g, boundary - 5 + g % 7, $urandom_range(0, 99), 800 + 150 * (g % 11));
      wait_seq(boundary + 6);
      run_crossings(3);
      accept();
      run_crossings(knobs.orbit_length / 2);
    end
  endtask
endclass

// BCR in the wrong phase and in the right phase at the wrong crossing
class eb_test_bcr extends eb_test_base;
  function new(eb_env env);
    super.new(env, "bcr");
    min_events = 4;
  endfunction

  virtual task body();
    bit [31:0] value;
    knobs.follow_bcr = 1;
    knobs.pulse_per_mille = 10;
    // wrong phase: nothing moves, the phase-error flag is set
    run_crossings(5);
    env.wait_front_end(10, 7);
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(20);
    env.read(REG_STICKY, value);
    accept();
    run_crossings(20);
    env.write(REG_STICKY, 32'h1);
    // a BCR in phase 14 of crossing 0 (next crossing 1) is not a wrap: crossing error. The
    // front end follows it, and the expected marker moves with the crossing counter.
    env.wait_front_end(0, 14);
    knobs.follow_bcr = 2;
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(20);
    knobs.follow_bcr = 1;
    env.read(REG_STICKY, value);
    accept();
    run_crossings(knobs.orbit_length);
    env.write(REG_STICKY, 32'h2);
    // the same at crossing 5 without the front end following: lane errors, until a BCR at the
    // front end's last crossing realigns the block to the lanes and they relock
    env.wait_front_end(5, 14);
    env.strobes.request(STROBE_BCR);
    run_crossings(2 * knobs.orbit_length);
    env.read(REG_STICKY, value);
    env.wait_front_end(knobs.orbit_length - 1, 14);
    env.strobes.request(STROBE_BCR);
    run_crossings(3 * knobs.orbit_length);
    // a BCR in phase 14 of the last crossing changes nothing
    env.wait_front_end(knobs.orbit_length - 1, 14);
    env.strobes.request(STROBE_BCR);
    run_crossings(1);
    accept();
    run_crossings(2 * knobs.orbit_length);
    for (int s = 0; s < knobs.num_slices; s++) env.read(lane_address(s, WORD_LANE_ERRORS), value);
    accept();
    run_crossings(20);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Every channel of every slice switching at one boundary
class eb_test_switch_all extends eb_test_base;
  function new(eb_env env);
    super.new(env, "switch_all");
    min_events = 3;
  endfunction

  virtual task body();
    eb_axil_txn t;
    knobs.pulse_per_mille = 60;
    knobs.pulse_isolation = 4;
    run_crossings(10);
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      int scale = 1 + g % 3;
      void'(env.axil.post_write(
          channel_address(
              g, WORD_COEF01
          ),
          32'(env.fe.coefficients[0] * scale / 2) | (32'(env.fe.coefficients[1] * scale / 2) << 16)
      ));
      void'(env.axil.post_write(
          channel_address(
              g, WORD_COEF23
          ),
          32'(env.fe.coefficients[2] * scale / 2) | (32'(env.fe.coefficients[3] * scale / 2) << 16)
      ));
      void'(env.axil.post_write(channel_address(g, WORD_ALIGN), 32'(g % 4)));
      void'(env.axil.post_write(
          channel_address(g, WORD_CAL), 32'(g % 50) | (32'(4 + g % 13) << 16)
      ));
      void'(env.axil.post_write(
          channel_address(g, WORD_RANGE_THR), 32'(1000 + g) | (32'(8000) << 16)
      ));
      void'(env.axil.post_write(channel_address(g, WORD_NOISE_CUT), 32'(g % 5)));
      t = env.axil.post_write(channel_address(g, WORD_ZS_THR), 32'(120 + g % 40));
    end
    void'(env.axil.post_write(REG_DECISION_TABLE, 32'hCCF0F0F4));
    void'(env.axil.post_write(REG_SAT_CODE, 32'd15000));
    t = env.axil.post_write(REG_READOUT_CONFIG, 32'h10000 | (32'd50 << 8) | (32'd3 << 4) | 32'd6);
    while (!t.done) env.wait_cycles(1);
    commit();
    for (int i = 0; i < 3; i++) begin
      accept();
      run_crossings(knobs.orbit_length / 2);
    end
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask
endclass

// The stream held off: queue full, overflow runs, run FIFO full and lost accepts
class eb_test_overflow extends eb_test_base;
  function new(eb_env env);
    super.new(env, "overflow");
    min_events = 40;
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 5;
    env.write(REG_IRQ_ENABLE, 32'h1C);
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
    // accepts every three crossings, with ECRs opening new overflow runs
    for (int i = 0; i < 70; i++) begin
      int strobes = STROBE_L1A;
      if (i >= 45 && i % 5 == 0) strobes |= STROBE_ECR;
      env.strobes.request(strobes);
      run_crossings(3);
    end
    run_crossings(20);
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
    // lost accepts show only when a later event skips their numbers, so wait for the stream
    // to go quiet and then send one more
    wait_stream_idle(3000);
    accept();
    run_crossings(60);
    read_readout_status();
    // clear the readout flags and counters, then one clean event
    env.write(REG_STICKY, 32'h1C);
    env.write(REG_COMMAND, 32'h10);
    env.wait_cycles(20);
    read_readout_status();
    accept();
    run_crossings(60);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Test pulses by strobe and by command, with repeats
class eb_test_test_pulse extends eb_test_base;
  function new(eb_env env);
    super.new(env, "test_pulse");
    min_events = 4;
  endfunction

  virtual task body();
    env.write(REG_TP_CONFIG, 32'd20 | (32'd3 << 16));
    env.write(REG_TP_REPEAT, 32'd2 | (32'd1 << 16));
    commit();
    run_crossings(knobs.orbit_length + 2);
    env.strobes.request(STROBE_TP);
    run_crossings(3 * knobs.orbit_length);
    env.write(REG_TP_CONFIG, 32'd5 | (32'd0 << 16));
    env.write(REG_TP_REPEAT, 32'd0);
    commit();
    run_crossings(knobs.orbit_length + 2);
    env.write(REG_COMMAND, 32'h1);
    env.wait_front_end(5, 0);
    accept();
    run_crossings(2 * knobs.orbit_length);
  endtask
endclass

// Register access: reset values, read-back, byte strobes, responses of unmapped addresses
class eb_test_registers extends eb_test_base;
  function new(eb_env env);
    super.new(env, "registers");
    min_events = 3;
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [15:0] globals[] = '{
        REG_ID,
        REG_COMMIT,
        REG_STATUS,
        REG_STICKY,
        REG_IRQ_ENABLE,
        REG_ORBIT_LENGTH,
        REG_VETO,
        REG_SAT_CODE,
        REG_DECISION_TABLE,
        REG_READOUT_CONFIG,
        REG_BUSY_CONFIG,
        REG_TP_CONFIG,
        REG_TP_REPEAT,
        REG_RATE_CONFIG,
        REG_SPY_CONFIG,
        REG_PLAYBACK_CONFIG,
        REG_SEED_THRESHOLD
    };
    foreach (globals[i]) env.read(globals[i], value);
    // release 1.4 as the interface gives it, beside the model's comparison
    env.read(REG_ID, value);
    if (value !== {16'hEB50, 8'(knobs.num_slices), 8'h15})
      fail($sformatf("ID reads %08h, release 1.4 of %0d slices expected", value, knobs.num_slices));
    for (int w = 0; w < 16; w++) env.read(channel_address(17, w), value);
    for (int w = 0; w < 16; w++) env.read(lane_address(1, w), value);
    // unmapped and read-only
    env.read(16'h0030, value);
    env.read(16'h0FFC, value);
    env.read(16'h1200, value);
    env.read(16'h3000 + 16'(4 * 15 * knobs.num_slices), value);
    env.read(16'h4000 + 16'(16'h400 * knobs.num_slices), value);
    env.read(REG_COMMAND, value);
    env.write(REG_ID, 32'h1234);
    env.write(REG_STATUS, 32'hFFFF);
    env.write(REG_EVENT_COUNT, 1);
    env.write(channel_address(3, WORD_PED_VALUE), 5);
    env.write(16'hFFF0, 5);
    // byte strobes and read-back of every shadow
    env.write(REG_DECISION_TABLE, 32'h12345678, 4'b0101);
    env.read(REG_DECISION_TABLE, value);
    env.write(REG_READOUT_CONFIG, 32'hFFFFFFFF, 4'b0010);
    env.read(REG_READOUT_CONFIG, value);
    env.write(channel_address(20, WORD_CAL), 32'hFFFFFFFF, 4'b1000);
    env.read(channel_address(20, WORD_CAL), value);
    env.write(REG_SEED_THRESHOLD, 32'hFFFFFFFF, 4'b0010);
    env.read(REG_SEED_THRESHOLD, value);
    env.write(REG_SEED_THRESHOLD, 32'hFFFFF0FF, 4'b1101);
    env.read(REG_SEED_THRESHOLD, value);
    for (int i = 0; i < 128; i += 9) begin
      env.write(REG_BUNCH_PATTERN + 16'(4 * i), $urandom());
      env.read(REG_BUNCH_PATTERN + 16'(4 * i), value);
    end
    env.write(lane_address(2, WORD_PLAYBACK_ADDR), 32'h1FE);
    env.write(lane_address(2, WORD_PLAYBACK_DATA), 32'h1234);
    env.write(lane_address(2, WORD_PLAYBACK_DATA), 32'h4321);
    env.read(lane_address(2, WORD_PLAYBACK_ADDR), value);
    // restore the readout settings and the table, give objects a seed threshold, commit, and read
    // during the hold-off
    env.write(REG_DECISION_TABLE, 32'hCCF0F0F0);
    env.write(REG_READOUT_CONFIG, 32'h2825);
    env.write(REG_SEED_THRESHOLD, 32'd40);
    commit();
    env.wait_front_end(0, 0);
    void'(env.axil.post_write(REG_VETO, 32'd3));
    for (int i = 0; i < 6; i++) env.read(REG_COMMIT, value);
    env.wait_axil_idle();
    env.read(REG_VETO, value);
    accept();
    run_crossings(knobs.orbit_length);
    // readout settings out of range act clamped and read back as written
    env.write(REG_READOUT_CONFIG, 32'h0 | (32'd3 << 4) | (32'd127 << 8));
    commit();
    run_crossings(knobs.orbit_length + 1);
    env.read(REG_READOUT_CONFIG, value);
    accept();
    env.write(REG_READOUT_CONFIG, 32'd7 | (32'd7 << 4) | (32'd5 << 8) | (32'd1 << 16));
    commit();
    run_crossings(knobs.orbit_length + 1);
    accept();
    run_crossings(knobs.orbit_length);
  endtask
endclass

// Pedestal tracker on empty crossings, pedestal loads, software mask and coarse delays
class eb_test_pedestal extends eb_test_base;
  eb_status_reads status;

  function new(eb_env env);
    super.new(env, "pedestal");
    min_events = 4;
  endfunction

  virtual task body();
    eb_axil_txn t;
    bit [31:0] value;
    // the true pedestals differ from the loaded ones, so the trackers must walk
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      env.fe.lanes[g/15].pedestal[g%15] = knobs.pedestal + g % 23 - 8;
    // three crossings in four are empty
    for (int w = 0; w < 128; w++)
      void'(env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * w), 32'hEEEEEEEE));
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      void'(env.axil.post_write(
          channel_address(
              g, WORD_PED_CONFIG
          ),
          32'(g % 8) | (32'(g % 3) << 8) | (32'(g % 5 != 0) << 16)
      ));
      void'(env.axil.post_write(
          channel_address(g, WORD_ALIGN), 32'(g % 16) | (32'(g % 29 == 7) << 8)
      ));
      if (g % 4 == 1)
        void'(env.axil.post_write(channel_address(g, WORD_PED_LOAD), 32'(90 + g % 30)));
    end
    // result words in the spy, and a busy level that events on their way out reach
    status = new(this);
    status.spy_post = 5;
    void'(env.axil.post_write(REG_SPY_CONFIG, 32'h0501));
    status.program_busy();
    t = env.axil.post_write(REG_VETO, 32'd1);
    while (!t.done) env.wait_cycles(1);
    commit();
    knobs.pulse_per_mille = 15;
    for (int i = 0; i < 4; i++) begin
      run_crossings(knobs.orbit_length);
      accept();
      env.read(channel_address(4 * i + 1, WORD_PED_VALUE), value);
      env.read(channel_address(4 * i + 1, WORD_CH_STATUS), value);
      status.read_pedestals(6);
    end
    status.backlog();
    status.spy_capture(24);
    // drop the software mask and the delays again at one boundary
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      t = env.axil.post_write(channel_address(g, WORD_ALIGN), 32'd0);
    while (!t.done) env.wait_cycles(1);
    commit();
    run_crossings(knobs.orbit_length);
    accept();
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    status.require(1, 1, 0, 1);
  endtask
endclass

// Playback of loaded sample words, masks included, in place of the lanes
class eb_test_playback extends eb_test_base;
  function new(eb_env env);
    super.new(env, "playback");
    min_events = 3;
  endfunction

  virtual task body();
    eb_axil_txn t;
    int length = 20;
    for (int s = 0; s < knobs.num_slices; s++) begin
      for (int x = 0; x < 32; x++) begin
        void'(env.axil.post_write(lane_address(s, WORD_PLAYBACK_ADDR), 32'(16 * x)));
        for (int c = 0; c < 15; c++) begin
          int raw = knobs.pedestal + $urandom_range(0, 4);
          int mask = 0;
          // a pulse on every third channel, saturated on some, masked samples on a few
          if (c % 3 == s % 3 && x % 10 == 4) raw += 1500 + 400 * c;
          if (c % 3 == s % 3 && x % 10 == 5) raw += 3000 + 800 * c;
          if (c % 3 == s % 3 && x % 10 == 6) raw += 900 + 200 * c;
          if (c == 7 && x % 10 == 5) raw = 16383;
          if (c == 11 && x == 13) mask = 1;
          if (raw > 16383) raw = 16383;
          t = env.axil.post_write(lane_address(s, WORD_PLAYBACK_DATA),
                                  32'(raw) | (32'(mask) << 14));
        end
      end
    end
    while (!t.done) env.wait_cycles(1);
    env.write(REG_PLAYBACK_CONFIG, 32'h1 | (32'(length - 1) << 8));
    commit();
    for (int i = 0; i < 3; i++) begin
      run_crossings(knobs.orbit_length / 2 + 7);
      accept();
    end
    env.write(REG_PLAYBACK_CONFIG, 32'h0);
    commit();
    run_crossings(knobs.orbit_length);
  endtask
endclass

// An orbit-length commit with the front end switching at the same boundary, then back
class eb_test_orbit_length extends eb_test_base;
  function new(eb_env env);
    super.new(env, "orbit_length");
    min_events = 3;
  endfunction

  task change_length(int length);
    env.write(REG_ORBIT_LENGTH, 32'(length - 1));
    commit();
    // the orbit that starts at the boundary has the new length, in the block and the front end
    env.wait_front_end(0, 0);
    env.wait_cycles(2);
    env.fe.orbit_length = length;
    knobs.orbit_length  = length;
  endtask

  virtual task body();
    bit [31:0] value;
    knobs.pulse_per_mille = 10;
    run_crossings(10);
    change_length(40);
    run_crossings(3 * 40);
    accept();
    for (int s = 0; s < knobs.num_slices; s++) env.read(lane_address(s, WORD_LANE_STATUS), value);
    change_length(64);
    run_crossings(3 * 64);
    accept();
    run_crossings(20);
    accept();
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask
endclass

// Reset in each of the first cycles of an AXI write, an AXI read and an event on the stream
class eb_test_reset_points extends eb_test_random;
  function new(eb_env env);
    super.new(env);
    name = "reset_points";
    min_events = 5;
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 10;
    for (int k = 0; k < 5; k++) begin
      eb_axil_txn w;
      eb_axil_txn r;
      // an event on its way out: reset k cycles after its first beat
      accept();
      while (env.events.current == null) begin
        env.wait_cycles(1);
        check_stop();
      end
      env.wait_cycles(k);
      w = env.axil.post_write(channel_address(k, WORD_PEAK_THR), 32'(100 + k));
      r = env.axil.post_read(REG_VETO);
      env.wait_cycles(k);
      reset_in_traffic(k + 1);
      accept();
      run_crossings(50);
    end
  endtask
endclass

function automatic eb_test_base create_test(string name, eb_env env);
  eb_test_smoke        smoke;
  eb_test_random       random_traffic;
  eb_test_reset        reset_traffic;
  eb_test_flat_top     flat_top;
  eb_test_sat_edges    sat_edges;
  eb_test_adjacent     adjacent;
  eb_test_parity_fir   parity_fir;
  eb_test_write_burst  write_burst;
  eb_test_commit_pulse commit_pulse;
  eb_test_bcr          bcr;
  eb_test_switch_all   switch_all;
  eb_test_overflow     overflow;
  eb_test_test_pulse   test_pulse;
  eb_test_registers    registers;
  eb_test_pedestal     pedestal;
  eb_test_playback     playback;
  eb_test_orbit_length orbit_length;
  eb_test_reset_points reset_points;
  case (name)
    "smoke": begin
      smoke = new(env);
      return smoke;
    end
    "random": begin
      random_traffic = new(env);
      return random_traffic;
    end
    "reset": begin
      reset_traffic = new(env);
      return reset_traffic;
    end
    "flat_top": begin
      flat_top = new(env);
      return flat_top;
    end
    "sat_edges": begin
      sat_edges = new(env);
      return sat_edges;
    end
    "adjacent": begin
      adjacent = new(env);
      return adjacent;
    end
    "parity_fir": begin
      parity_fir = new(env);
      return parity_fir;
    end
    "write_burst": begin
      write_burst = new(env);
      return write_burst;
    end
    "commit_pulse": begin
      commit_pulse = new(env);
      return commit_pulse;
    end
    "bcr": begin
      bcr = new(env);
      return bcr;
    end
    "switch_all": begin
      switch_all = new(env);
      return switch_all;
    end
    "overflow": begin
      overflow = new(env);
      return overflow;
    end
    "test_pulse": begin
      test_pulse = new(env);
      return test_pulse;
    end
    "registers": begin
      registers = new(env);
      return registers;
    end
    "pedestal": begin
      pedestal = new(env);
      return pedestal;
    end
    "playback": begin
      playback = new(env);
      return playback;
    end
    "orbit_length": begin
      orbit_length = new(env);
      return orbit_length;
    end
    "reset_points": begin
      reset_points = new(env);
      return reset_points;
    end
    "latency", "latency_os": return create_target_test(name, env);
    "throughput", "throughput_comp", "throughput_incompressible":
    return create_target_test(name, env);
    "efficiency_unsat": return create_target_test(name, env);
    "efficiency_sat": return create_target_test(name, env);
    "cycle_counts": return create_target_test(name, env);
    "overflow_fill", "overflow_alternate", "overflow_ecr_wrap", "overflow_commit", "overflow_limit": return create_overflow_test(name, env);
    "rate_meter": return create_status_test(name, env);
    "reset_pulse": return create_reset_test(name, env);
    "commit_first_bcr": return create_commit_bcr_test(name, env);
    "commit_in_clear": return create_clear_test(name, env);
    "bunch_learn", "bunch_renumber", "bunch_length", "bunch_setup", "bunch_taint",
        "bunch_table_meet", "bunch_reset", "bunch_table_fill", "bunch_first_orbit":
    return create_bunch_test(name, env);
    "efficiency_bunch": return create_target_test(name, env);
    "sets_random", "sets_limits_commit", "sets_pattern_commit", "sets_reset_train",
        "sets_realign_train":
    return create_sets_test(name, env);
    "efficiency_sets_unsat", "efficiency_sets_sat": return create_target_test(name, env);
    "efficiency_os_unsat", "efficiency_os_sat", "time_resolution":
    return create_target_test(name, env);
    "sets_setup_installed", "sets_settle_gate", "sets_ring_overwrite":
    return create_sets_learn_test(name, env);
    "sets_first_bcr": return create_first_bcr_test(name, env);
    "os_random", "os_saturated", "os_clip", "os_d_nonpositive":
    return create_oversampled_test(name, env);
    "os_late_errors", "os_skew", "os_set_change", "os_corr_one", "os_mode_commit", "os_reset",
        "os_ring_overwrite":
    return create_os_modes_test(name, env);
    "os_veto_train", "os_filter_commit", "os_first_bcr", "os_primary_saturated":
    return create_os_review_test(name, env);
    "cluster_maps", "cluster_shapes", "cluster_commit", "cluster_masked", "cluster_oversampled",
        "cluster_reset":
    return create_cluster_test(name, env);
    "lost_first": return create_lost_first_test(name, env);
    "table_addr_meet", "spy_addr_meet", "tp_commit_crossing", "tp_commit_delay",
        "tp_commit_repeat", "tp_commit_request":
    return create_meet_test(name, env);
    "busy_reset": return create_busy_reset_test(name, env);
    "learn_reset_one", "reset_one_traffic": return create_reset_one_test(name, env);
    "comp_windows", "comp_masked_saturated", "comp_extremes", "comp_empty", "comp_commit_burst",
        "comp_stall_verbatim", "comp_reset":
    return create_compress_test(name, env);
    default: return create_cover_test(name, env);
  endcase
endfunction
