// Tests that reach the cover points of the plan the other tests leave open

// Reset in each of the first 20 cycles of an AXI write, an AXI read and an event
class eb_test_reset_cycles extends eb_test_base;
  function new(eb_env env);
    super.new(env, "reset_cycles");
    min_events = 4;
  endfunction

  // Holds an empty event at its first beat and a write and a read at their
  // responses, then resets so that the event has been open for age + 1 edges
  // and the two accesses for age edges.
  task reset_at(int age);
    eb_axil_txn write;
    eb_axil_txn read;
    env.sink.stalled = 1;
    knobs.bready_per_cent = 0;
    knobs.rready_per_cent = 0;
    accept();
    while (!env.sink.pending) begin
      env.wait_cycles(1);
      check_stop();
    end
    write = env.axil.post_write(REG_IRQ_ENABLE, 32'(age));
    read = env.axil.post_read(REG_ORBIT_LENGTH);
    env.wait_cycles(age);
    if (write.done || read.done || !env.sink.pending)
      fail($sformatf("a transfer ended before the reset after %0d cycles", age));
    env.reset_edges = 3;
    env.wait_cycles(4);
    if (!write.aborted || !read.aborted) fail("the reset did not abort the open accesses");
    env.sink.stalled = 0;
    knobs.bready_per_cent = 100;
    knobs.rready_per_cent = 100;
  endtask

  virtual task run();
    bit [31:0] value;
    knobs.axil_stagger = 0;
    env.reset(6);
    for (int age = 0; age <= 20; age++) begin
      reset_at(age);
      // the block answers normally right after the reset
      env.write(REG_IRQ_ENABLE, 32'h15);
      env.read(REG_IRQ_ENABLE, value);
      if (value != 32'h15) fail($sformatf("IRQ_ENABLE read %08x after a reset", value));
    end
    setup();
    knobs.pulse_per_mille = 10;
    for (int i = 0; i < 4; i++) begin
      accept();
      run_crossings(10);
    end
    knobs.pulse_per_mille = 0;
    finish_test();
  endtask
endclass

// Every window with and without zero suppression, every pre-sample count, and ECRs between accepts
class eb_test_readout_settings extends eb_test_base;
  function new(eb_env env);
    super.new(env, "readout_settings");
    min_events = 28;
  endfunction

  virtual task body();
    eb_axil_txn t;
    // zero suppression passes only channels with a pulse
    for (int g = 0; g < 15 * knobs.num_slices; g++)
    t = env.axil.post_write(channel_address(g, WORD_ZS_THR), 32'(knobs.pedestal + 300));
    while (!t.done) env.wait_cycles(1);
    knobs.pulse_per_mille = 30;
    for (int window = 1; window <= 7; window++) begin
      for (int zs = 0; zs < 2; zs++) begin
        int pre = zs != 0 ? (window - 1) / 2 : window - 1;
        env.write(REG_READOUT_CONFIG, 32'(window) | (32'(pre) << 4) | (32'(16 + 8 * window) << 8) |
                  (32'(zs) << 16));
        commit();
        run_crossings(knobs.orbit_length + 2);
        accept();
        run_crossings(4);
        accept();
        run_crossings(3);
        env.strobes.request(STROBE_ECR);
        run_crossings(2);
      end
    end
    knobs.pulse_per_mille = 0;
    run_crossings(10);
  endtask
endclass

// Bunch-pattern reads and writes, partial and full, started in each phase of the
// crossing before a pattern-word prefetch and in the last crossing of the orbit,
// a write with no strobes, and a write during the copy-back after a commit
class eb_test_pattern_access extends eb_test_base;
  function new(eb_env env);
    super.new(env, "pattern_access");
    min_events = 2;
  endfunction

  virtual task body();
    bit [31:0] value;
    eb_axil_txn t;
    knobs.pulse_per_mille = 10;
    for (int phase = 0; phase < 15; phase++) begin
      env.wait_front_end(31, phase);
      void'(env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * phase), 32'h5A5A_5A5A ^ 32'(phase),
                                4'(1 << (phase % 4))));
      void'(env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * (phase + 32)),
                                32'hA5A5_A5A5 ^ 32'(phase)));
      t = env.axil.post_read(REG_BUNCH_PATTERN + 16'(4 * phase));
      env.wait_front_end(knobs.orbit_length - 1, 8);
      void'(env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * (phase + 64)), 32'hF0F0_F0F0, 4'h3));
      t = env.axil.post_read(REG_BUNCH_PATTERN + 16'(4 * (phase + 64)));
      while (!t.done) env.wait_cycles(1);
    end
    // a write with every strobe low changes nothing
    env.write(REG_BUNCH_PATTERN + 16'(4 * 2), 32'hFFFF_FFFF, 4'h0);
    env.read(REG_BUNCH_PATTERN + 16'(4 * 2), value);
    // a commit swaps the banks and copies back, and accesses wait for the copy
    commit();
    env.wait_front_end(0, 0);
    env.wait_cycles(1);
    t = env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * 1), 32'h0000_0002, 4'h1);
    env.read(REG_COMMIT, value);
    while (!t.done) env.wait_cycles(1);
    env.read(REG_BUNCH_PATTERN + 16'(4 * 1), value);
    accept();
    run_crossings(knobs.orbit_length);
    commit();
    run_crossings(knobs.orbit_length + 4);
    accept();
    run_crossings(10);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Bunch-pattern reads in the clear after reset, in the commit hold-off and in
// the copy-back, each of a word that the clear or the copy-back changes. The
// address must be taken at once and the response must wait for the end of the
// hold.
class eb_test_pattern_read_holdoff extends eb_test_base;
  int plain_wait;

  function new(eb_env env);
    super.new(env, "pattern_read_holdoff");
    min_events = 1;
  endfunction

  task timed_read(bit [15:0] addr, output eb_axil_txn t, output longint posted);
    env.wait_axil_idle();
    posted = env.cycle;
    t = env.axil.post_read(addr);
    while (!t.done) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // The scoreboard compares the data with the shadow bank at the response.
  // Where the read was posted in reset, the address wait includes the closed
  // ports and is not compared.
  task held_read(int word, string where, bit timed);
    eb_axil_txn t;
    longint posted;
    longint free_from;
    timed_read(REG_BUNCH_PATTERN + 16'(4 * word), t, posted);
    free_from = eb_model_pattern_free(env.sb.model);
    $display(
        "%s: read of word %0d posted at %0d, AR at %0d, RVALID at %0d, free from %0d, data %08x",
        where, word, posted, t.ar_cycle, t.r_valid_cycle, free_from, t.rdata);
    if (t.aborted) fail($sformatf("%s: the read was cut off", where));
    else if (t.ar_cycle >= free_from)
      fail($sformatf("%s: the read address was taken at %0d, not before the hold ended at %0d",
                     where, t.ar_cycle, free_from));
    else if (timed && t.ar_cycle - posted > plain_wait)
      fail($sformatf("%s: the read address waited %0d cycles, a plain register read %0d", where,
                     t.ar_cycle - posted, plain_wait));
    else if (t.r_valid_cycle < free_from)
      fail($sformatf("%s: RVALID rose at %0d, before the hold ended at %0d", where,
                     t.r_valid_cycle, free_from));
  endtask

  task wait_commit_boundary();
    while (eb_model_pattern_free(env.sb.model) <= env.cycle) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  virtual task body();
    eb_axil_txn t;
    longint posted;
    timed_read(REG_ID, t, posted);
    plain_wait = int'(t.ar_cycle - posted);

    // clear after reset
    env.write(REG_BUNCH_PATTERN + 16'(4 * 5), 32'hDEAD_BEEF);
    env.reset_edges = 6;
    env.wait_cycles(2);
    held_read(5, "clear after reset", 0);
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();

    // commit hold-off
    env.write(REG_BUNCH_PATTERN, 32'h0000_00F0);
    commit();
    wait_commit_boundary();
    env.write(REG_BUNCH_PATTERN, 32'h0000_0F00);
    commit();
    wait_commit_boundary();
    held_read(0, "commit hold-off", 1);

    // copy-back, after the hold-off
    env.write(REG_BUNCH_PATTERN + 16'(4 * 127), 32'h8000_0001);
    commit();
    wait_commit_boundary();
    env.wait_cycles(140);
    held_read(127, "copy-back", 1);

    accept();
    run_crossings(10);
  endtask
endclass

// Single-byte writes into every writable word of a channel and a lane block of
// each slice, read back, with BREADY and RREADY low in most cycles
class eb_test_axil_stall extends eb_test_base;
  function new(eb_env env);
    super.new(env, "axil_stall");
    min_events = 3;
  endfunction

  virtual task body();
    bit [31:0] value;
    int channel_words[] = '{
        WORD_ALIGN,
        WORD_PED_CONFIG,
        WORD_PED_LOAD,
        WORD_COEF01,
        WORD_COEF23,
        WORD_COEF4,
        WORD_PEAK_THR,
        WORD_SAT_THR,
        WORD_RANGE_THR,
        WORD_CAL,
        WORD_NOISE_CUT,
        WORD_ZS_THR
    };
    int lane_words[] = '{WORD_SPY_ADDR, WORD_PLAYBACK_ADDR};
    eb_axil_txn t;
    knobs.bready_per_cent = 25;
    knobs.rready_per_cent = 25;
    for (int s = 0; s < knobs.num_slices; s++) begin
      int g = 15 * s + (4 * s + 2) % 15;
      foreach (channel_words[i]) begin
        for (int b = 0; b < 4; b++) begin
          env.write(channel_address(g, channel_words[i]), $urandom(), 4'(1 << b));
          env.read(channel_address(g, channel_words[i]), value);
        end
      end
      foreach (lane_words[i]) begin
        for (int b = 0; b < 2; b++) begin
          env.write(lane_address(s, lane_words[i]), $urandom(), 4'(1 << b));
          env.read(lane_address(s, lane_words[i]), value);
        end
      end
      env.write(channel_address(g, WORD_CH_STATUS), 32'h1, 4'h1);
      env.read(channel_address(g, WORD_CH_STATUS), value);
    end
    // channel writes and reads issued together, so that some meet on the configuration bus
    knobs.bready_per_cent = 100;
    knobs.rready_per_cent = 100;
    for (int i = 0; i < 40; i++) begin
      void'(env.axil.post_write(channel_address(i % 15, WORD_PEAK_THR), 32'(40 + i)));
      t = env.axil.post_read(channel_address(15 + i % 15, WORD_PEAK_THR));
      while (!t.done) env.wait_cycles(1);
      env.wait_axil_idle();
    end
    // the block runs with the scrambled channels, then with them restored
    commit();
    knobs.pulse_per_mille = 15;
    run_crossings(knobs.orbit_length + 4);
    accept();
    run_crossings(6);
    for (int s = 0; s < knobs.num_slices; s++) begin
      int g = 15 * s + (4 * s + 2) % 15;
      void'(env.axil.post_write(channel_address(g, WORD_ALIGN), 32'd0));
      void'(env.axil.post_write(channel_address(g, WORD_PED_CONFIG), 32'd0));
      t = post_channel(g);
    end
    while (!t.done) env.wait_cycles(1);
    commit();
    run_crossings(knobs.orbit_length + 4);
    accept();
    run_crossings(6);
    accept();
    knobs.pulse_per_mille = 0;
    knobs.bready_per_cent = 100;
    knobs.rready_per_cent = 100;
    run_crossings(10);
  endtask
endclass

// A parity error at each of the seven positions of the identification window,
// on every channel of a slice, then the unmask after a clear
class eb_test_parity_window extends eb_test_base;
  function new(eb_env env);
    super.new(env, "parity_window");
    min_events = 14;
  endfunction

  function int channel_of(int s, int position);
    return (2 * (position + 3) + s) % 15;
  endfunction

  virtual task body();
    bit [31:0] value;
    for (int position = -3; position <= 3; position++) begin
      longint s0 = quiet_seq(5);
      for (int s = 0; s < knobs.num_slices; s++) begin
        int c = channel_of(s, position);
        int g = 15 * s + c;
        // the pulse peaks at s0 + 1, and an unflagged neighbour shows it identified
        env.fe.add_pulse(g, s0, 60, 3000);
        env.fe.lanes[s].inject_parity(s0 + 1 + position, c);
        env.cov.sample_parity(c, position);
        if (c < 14) env.fe.add_pulse(g + 1, s0, 60, 3000);
      end
      wait_seq(s0 + 8);
      run_crossings(4);
      accept();
      run_crossings(8);
      for (int s = 0; s < knobs.num_slices; s++) begin
        int g = 15 * s + channel_of(s, position);
        env.read(channel_address(g, WORD_CH_STATUS), value);
        wait_channel_gap(g);
        env.write(channel_address(g, WORD_CH_STATUS), 1);
      end
      run_crossings(2);
      s0 = quiet_seq(4);
      for (int s = 0; s < knobs.num_slices; s++)
      env.fe.add_pulse(15 * s + channel_of(s, position), s0, 60, 2500);
      wait_seq(s0 + 8);
      run_crossings(4);
      accept();
      run_crossings(6);
    end
  endtask
endclass

// Test-pulse accepts while the stream is stalled: one copied normally, one
// queued until its window is lost, one counted in an overflow run
class eb_test_overflow_kinds extends eb_test_base;
  function new(eb_env env);
    super.new(env, "overflow_kinds");
    min_events = 40;
  endfunction

  virtual task body();
    env.write(REG_TP_CONFIG, 32'd10);
    env.write(REG_TP_REPEAT, 32'd3 | (32'd1 << 16));
    commit();
    run_crossings(knobs.orbit_length + 2);
    env.wait_front_end(0, 0);
    knobs.pulse_per_mille = 5;
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
    for (int i = 0; i < 66; i++) begin
      if (i == 1) env.write(REG_COMMAND, 32'h1);
      accept();
      run_crossings(3);
    end
    run_crossings(40);
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
    wait_stream_idle(3000);
    accept();
    run_crossings(60);
    knobs.pulse_per_mille = 0;
  endtask
endclass

// With the stream stalled, an ECR with every overflow accept opens a run each,
// until the run FIFO is full and accepts are lost
class eb_test_overflow_lost extends eb_test_base;
  function new(eb_env env);
    super.new(env, "overflow_lost");
    min_events = 100;
  endfunction

  virtual task body();
    bit [31:0] value;
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
    for (int i = 0; i < 110; i++) begin
      env.strobes.request(i >= 40 ? STROBE_L1A | STROBE_ECR : STROBE_L1A);
      run_crossings(2);
    end
    env.read(REG_STICKY, value);
    run_crossings(20);
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
    wait_stream_idle(3000);
    accept();
    run_crossings(60);
  endtask
endclass

function automatic eb_test_base create_cover_test(string name, eb_env env);
  eb_test_reset_cycles     reset_cycles;
  eb_test_readout_settings readout_settings;
  eb_test_pattern_access   pattern_access;
  eb_test_axil_stall       axil_stall;
  eb_test_parity_window    parity_window;
  eb_test_overflow_kinds   overflow_kinds;
  eb_test_pattern_read_holdoff pattern_read_holdoff;
  eb_test_overflow_lost    overflow_lost;
  case (name)
    "reset_cycles": begin
      reset_cycles = new(env);
      return reset_cycles;
    end
    "readout_settings": begin
      readout_settings = new(env);
      return readout_settings;
    end
    "pattern_access": begin
      pattern_access = new(env);
      return pattern_access;
    end
    "pattern_read_holdoff": begin
      pattern_read_holdoff = new(env);
      return pattern_read_holdoff;
    end
    "axil_stall": begin
      axil_stall = new(env);
      return axil_stall;
    end
    "parity_window": begin
      parity_window = new(env);
      return parity_window;
    end
    "overflow_lost": begin
      overflow_lost = new(env);
      return overflow_lost;
    end
    "overflow_kinds": begin
      overflow_kinds = new(env);
      return overflow_kinds;
    end
    default: return null;
  endcase
endfunction
