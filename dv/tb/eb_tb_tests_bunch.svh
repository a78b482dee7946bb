// Bunch-position correction: learning, installs, discards and software access of the table

class eb_test_bunch extends eb_test_base;
  int     learn_k                  = 1;
  int     learn_channels      [$];
  int     installs_read            = -1;
  int     discards_read            = -1;
  int     checked_reads;
  int     table_reads_checked;
  int     bunch_reads_checked;
  int     idle_status_checked;
  longint frames_at_install        = -1;
  string  missing;

  function new(eb_env env, string name, int orbit_length);
    super.new(env, name);
    knobs.orbit_length = orbit_length;
    env.fe.orbit_length = orbit_length;
    knobs.train_on = 1;
    env.fe.train_changed();
  endfunction

  virtual task run();
    setup();
    body();
    finish_bunch();
  endtask

  // A test also fails when what it was written to exercise never happened
  function void require(bit condition, string what);
    if (condition || missing != "") return;
    missing = what;
    env.sb.note($sformatf("requirement of the test not met: %s", what));
  endfunction

  task finish_bunch();
    drain();
    read_readout_status();
    at_crossing(8);
    read_learning();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    require(checked_reads > 0, "no register read was checked by the model");
    require(bunch_reads_checked > 0, "no BUNCH read was checked by the model");
    require(idle_status_checked > 0, "no LEARN_STATUS read checked in full while no gate collects");
    if (frames_at_install >= 0)
      require(env.frames.valid_frames > frames_at_install,
              "no valid frame compared after the first install");
    if (failure == "" && env.sb.mismatches() == 0 && missing != "") failure = missing;
    report();
  endtask

  // Orbit timing. Each task returns right after the edge it names has been sampled.
  task next_boundary();
    env.wait_front_end(0, 0);
    env.wait_cycles(1);
    check_stop();
  endtask

  task boundaries(int n);
    repeat (n) next_boundary();
  endtask

  task at_crossing(int x, int phase = 0);
    env.wait_front_end(x % knobs.orbit_length, phase);
    env.wait_cycles(1);
    check_stop();
  endtask

  // A BCR in phase 14 of crossing x restarts the crossing numbers, and the front end follows
  task realign(int x);
    knobs.follow_bcr = 2;
    env.wait_front_end(x, 14);
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(2);
    knobs.follow_bcr = 1;
  endtask

  // An orbit-length commit at the next boundary, with the front end switching there too
  task change_length(int length);
    env.write(REG_ORBIT_LENGTH, 32'(length - 1));
    commit();
    env.wait_front_end(0, 0);
    env.wait_cycles(2);
    env.fe.orbit_length = length;
    knobs.orbit_length  = length;
    check_stop();
  endtask

  // Register access. A read fails the test unless the model answers OKAY and checks the bits
  // in need. Table entries and BUNCH may be read where the model leaves bits open (an install
  // write landing during the read, an installed bit changing), so those reads pass need = 0 and
  // the tests count the ones checked in full.
  task read_checked(bit [15:0] addr, output bit [31:0] value, input bit [31:0] need = '1);
    env.read(addr, value);
    // channel and orbit read 0 while no gate collects
    if (addr == REG_LEARN_STATUS && env.sb.last_response == 0 && !env.sb.last_expected[0] &&
        (env.sb.last_mask & 32'h0FFF_FF01) == 32'h0FFF_FF01)
      idle_status_checked++;
    if (env.sb.last_response == 0 && addr == REG_TABLE_DATA &&
        (env.sb.last_mask & 32'h1FFF) == 32'h1FFF)
      table_reads_checked++;
    if (env.sb.last_response == 0 && addr[5:2] == 4'(WORD_BUNCH) && addr >= 16'h4000 &&
        (env.sb.last_mask & 32'h103) == 32'h103)
      bunch_reads_checked++;
    if (env.sb.last_response != 0)
      require(0, $sformatf(
              "read of 0x%04x: the model answers response %0d", addr, env.sb.last_response));
    else if ((env.sb.last_mask & need) != need)
      require(0, $sformatf(
              "read of 0x%04x: the model checked bits %08x, the test needs %08x",
              addr,
              env.sb.last_mask,
              need
              ));
    else checked_reads++;
  endtask

  task set_mask(int channels[$]);
    bit [31:0] words[8];
    foreach (words[w]) words[w] = '0;
    foreach (channels[i]) words[channels[i]/32][channels[i]%32] = 1'b1;
    for (int w = 0; w < 8; w++) env.write(REG_LEARN_MASK + 16'(4 * w), words[w]);
  endtask

  task learn(bit enable, int k);
    env.write(REG_LEARN_CONFIG, 32'(enable) | (32'(k) << 8));
  endtask

  // Mask and enable written in mid-orbit, so the first gate starts at the next boundary, where
  // this returns
  task start_learning(int channels[$], int k);
    bit [31:0] value;
    at_crossing(knobs.orbit_length / 2);
    read_checked(REG_LEARN_STATUS, value);
    set_mask(channels);
    learn(1, k);
    next_boundary();
  endtask

  task bunch_word(int g, bit apply, bit install = 0);
    env.write(channel_address(g, WORD_BUNCH), 32'(apply) | (32'(install) << BUNCH_INSTALL));
  endtask

  task apply_all(int channels[$], bit apply);
    foreach (channels[i]) bunch_word(channels[i], apply);
  endtask

  // Counters and LEARN_STATUS change from T0(B) + 60 to T0(B) + 90, so callers read them from
  // crossing 8 of an orbit on
  task read_learning();
    bit [31:0] value;
    read_checked(REG_LEARN_STATUS, value);
    read_checked(REG_INSTALL_COUNT, value);
    installs_read = int'(value);
    read_checked(REG_DISCARD_COUNT, value);
    discards_read = int'(value);
    read_checked(REG_STICKY, value, 32'h80);
  endtask

  task read_bunch(int channels[$]);
    bit [31:0] value;
    foreach (channels[i]) read_checked(channel_address(channels[i], WORD_BUNCH), value, 32'h0);
  endtask

  // status in crossing 8 of every orbit for n orbits
  task watch_orbits(int n, int channels[$]);
    repeat (n) begin
      at_crossing(8);
      read_learning();
      read_bunch(channels);
    end
  endtask

  task table_address(int g, int x, bit increment);
    env.write(REG_TABLE_ADDR,
              32'(x & 'hFFF) | (32'(g & 'hFF) << 16) | (32'(increment) << TABLE_INCREMENT));
  endtask

  // bits 31:13 carry the sign, which the block ignores
  task table_write(int value, bit [3:0] strb = 4'hF);
    env.write(REG_TABLE_DATA, 32'(value), strb);
  endtask

  task table_read_channel(int g, int count);
    bit [31:0] value;
    table_address(g, 0, 1);
    repeat (count) read_checked(REG_TABLE_DATA, value, 32'h0);
  endtask

  task mark_first_install();
    if (frames_at_install < 0) frames_at_install = env.frames.valid_frames;
  endtask

  task pulses_and_accepts(int orbits, int per_mille);
    knobs.pulse_per_mille = per_mille;
    repeat (2 * orbits) begin
      run_crossings(knobs.orbit_length / 2 - 3);
      accept();
      run_crossings(3);
    end
    knobs.pulse_per_mille = 0;
    run_crossings(8);
  endtask
endclass

// Learning and install over channels with gaps in the mask and a wrap, with apply set and the
// train baseline on, then pulses on the corrected channels
class eb_test_bunch_learn extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_learn", 40);
    min_events = 8;
    learn_k = 1;
    if (knobs.num_slices == 4) learn_channels = '{0, 7, 31, 32, 47, 59};
    else learn_channels = '{0, 7, 31, 32, 47, 59, 128, 239};
    void'($value$plusargs("LEARN_K=%d", learn_k));
    // channel 32 sits far above the table range, so learning clamps it at 4095
    knobs.train_scale[32] = 3000;
  endfunction

  virtual task body();
    int gate_orbits = 1 << learn_k;
    int count = learn_channels.size();

    // channel 47 loads a pedestal far above its own, which drives its sums below -4096
    env.write(channel_address(47, WORD_PED_LOAD), 32'(env.fe.lanes[47/15].pedestal[47%15] + 1000));
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    at_crossing(8);
    read_bunch(learn_channels);

    start_learning(learn_channels, learn_k);
    watch_orbits(gate_orbits + 1, learn_channels);
    mark_first_install();
    watch_orbits((count - 1) * gate_orbits + 1, learn_channels);
    require(installs_read >= count, $sformatf(
            "INSTALL_COUNT %0d after one round of %0d channels", installs_read, count));

    // the wrap to the first channels, with pulses and accepts on the corrected channels
    knobs.pulse_per_mille = 12;
    repeat (3 * gate_orbits) begin
      at_crossing(8);
      read_learning();
      accept();
      at_crossing(knobs.orbit_length / 2);
      accept();
    end
    knobs.pulse_per_mille = 0;
    at_crossing(8);
    read_bunch(learn_channels);
    table_read_channel(7, knobs.orbit_length);
    table_read_channel(32, 4);
    table_read_channel(47, 4);

    // learning stops in mid-gate, the tables stay applied
    at_crossing(knobs.orbit_length / 2);
    learn(0, learn_k);
    boundaries(2);
    pulses_and_accepts(4, 15);
    at_crossing(8);
    read_learning();
    read_bunch(learn_channels);
    require(installs_read >= count + 2, $sformatf(
            "INSTALL_COUNT %0d after the wrap, at least %0d expected", installs_read, count + 2));
  endtask
endclass

// R16: crossing numbers restart by a BCR during an install orbit and in mid-gate
class eb_test_bunch_renumber extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_renumber", 36);
    min_events = 6;
    learn_channels = '{3, 20, 41};
  endfunction

  virtual task body();
    bit [31:0] value;
    env.write(REG_IRQ_ENABLE, 32'h80);
    apply_all(learn_channels, 1);
    commit();
    next_boundary();

    // gate of 3 in orbits 0 and 1, its install in orbit 2 with the gate of 20, whose install in
    // orbit 4 runs with the first gate orbit of 41
    start_learning(learn_channels, 1);
    watch_orbits(4, learn_channels);
    mark_first_install();
    at_crossing(8);
    read_learning();
    realign(20);
    watch_orbits(1, learn_channels);

    // the next gate, cut in its second orbit
    next_boundary();
    at_crossing(8);
    realign(knobs.orbit_length - 8);
    watch_orbits(1, learn_channels);
    require(discards_read >= 3, $sformatf(
            "DISCARD_COUNT %0d after two restarts that discard three gates", discards_read));
    env.read(REG_STICKY, value);

    // a whole round afterwards, with pulses
    knobs.pulse_per_mille = 8;
    repeat (7) begin
      at_crossing(8);
      read_learning();
      read_bunch(learn_channels);
      accept();
    end
    knobs.pulse_per_mille = 0;
    require(installs_read >= 2, $sformatf("INSTALL_COUNT %0d after a whole round", installs_read));

    // the discard flag, its interrupt and the counters cleared
    at_crossing(8);
    read_checked(REG_STICKY, value, 32'h80);
    require(value[STICKY_LEARN_DISCARD], "STICKY.learn_discard never read set");
    env.write(REG_STICKY, 32'h82);
    read_checked(REG_STICKY, value, 32'h80);
    env.write(REG_COMMAND, 32'h10);
    read_learning();
    learn(0, 1);
    pulses_and_accepts(3, 10);
  endtask
endclass

// R17: orbit-length commits at the boundary that opens an install orbit and at the one that
// closes it
class eb_test_bunch_length extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_length", 40);
    min_events = 6;
    learn_channels = '{5, 22, 50};
  endfunction

  virtual task body();
    apply_all(learn_channels, 1);
    commit();
    next_boundary();

    // 5 gates in orbits 0 and 1; the commit at 2 cuts its install, 22 gates in 2 and 3 and
    // installs in 4, 50 gates in 4 and 5 and installs in 6, and the commit at 7 closes that
    start_learning(learn_channels, 1);
    for (int orbit = 0; orbit < 16; orbit++) begin
      at_crossing(8);
      read_learning();
      read_bunch(learn_channels);
      if (orbit == 1) change_length(56);
      else if (orbit == 6) change_length(44);
      else next_boundary();
      if (orbit == 5) mark_first_install();
    end
    require(discards_read >= 3, $sformatf(
            "DISCARD_COUNT %0d after two length commits in install orbits", discards_read));
    require(installs_read >= 1, $sformatf("INSTALL_COUNT %0d", installs_read));

    // entries beyond the new length were written at length 56
    table_read_channel(22, 56);
    pulses_and_accepts(4, 12);
  endtask
endclass

// R18: a coefficient commit in mid-gate, a coarse delay on an installed channel, and the other
// set-up changes that clear the installed bit
class eb_test_bunch_setup extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_setup", 44);
    min_events = 6;
    learn_channels = '{4, 19};
  endfunction

  virtual task body();
    bit [31:0] value;
    int gain_channel[$] = '{19};
    knobs.pulse_per_mille = 3;
    apply_all(learn_channels, 1);
    commit();
    next_boundary();

    // both channels installed, then learning stops
    start_learning(learn_channels, 0);
    watch_orbits(2, learn_channels);
    mark_first_install();
    watch_orbits(2, learn_channels);
    at_crossing(knobs.orbit_length / 2);
    learn(0, 0);
    watch_orbits(2, learn_channels);

    // a coarse delay on 4, then a commit of the values in force on 19
    env.write(channel_address(4, WORD_ALIGN), 32'd2);
    commit();
    watch_orbits(1, learn_channels);
    accept();
    env.write(channel_address(19, WORD_COEF01), coef01());
    env.write(channel_address(19, WORD_COEF4), coef4());
    env.write(channel_address(19, WORD_PED_CONFIG), 32'd0);
    commit();
    watch_orbits(1, learn_channels);
    accept();

    // 19 alone with k = 2: gain doubled in orbit 2 of the gate, k = 3 written in orbit 1 of
    // the next, a pedestal load and then a pedestal set-up in later gates
    start_learning(gain_channel, 2);
    for (int orbit = 0; orbit < 16; orbit++) begin
      at_crossing(8);
      read_learning();
      read_bunch(learn_channels);
      if (orbit == 1) begin
        env.write(channel_address(19, WORD_COEF01),
                  32'(2 * env.fe.coefficients[0] & 'h3FF) |
                                                        (32'(2 * env.fe.coefficients[1] & 'h3FF) << 16));
        env.write(channel_address(19, WORD_COEF23),
                  32'(2 * env.fe.coefficients[2] & 'h3FF) |
                                                        (32'(2 * env.fe.coefficients[3] & 'h3FF) << 16));
        env.write(channel_address(19, WORD_COEF4),
                  32'(2 * env.fe.coefficients[4] & 'h3FF) | (32'(env.fe.drop) << 16));
        commit();
      end
      if (orbit == 3) learn(1, 3);
      if (orbit == 8) begin
        env.write(channel_address(19, WORD_PED_LOAD), 32'(env.fe.lanes[1].pedestal[4] + 3));
        learn(1, 1);
        commit();
      end
      if (orbit == 9) begin
        env.write(channel_address(19, WORD_PED_CONFIG), 32'd3 | (32'd1 << 8) | (32'd1 << 16));
        commit();
      end
      if (orbit % 3 == 2) accept();
    end
    require(discards_read >= 4, $sformatf(
            "DISCARD_COUNT %0d after a stop and three set-up commits in mid-gate", discards_read));
    require(installs_read >= 3, $sformatf("INSTALL_COUNT %0d", installs_read));
    read_checked(channel_address(19, WORD_COEF4), value);
    learn(0, 1);
    pulses_and_accepts(3, 12);
  endtask
endclass

// R19: test pulses and playback during gates
class eb_test_bunch_taint extends eb_test_bunch;
  localparam int PLAYBACK_LENGTH = 4;

  function new(eb_env env);
    super.new(env, "bunch_taint", 40);
    min_events = 4;
    learn_channels = '{6, 21};
  endfunction

  task load_playback();
    eb_axil_txn t;
    for (int s = 0; s < knobs.num_slices; s++) begin
      void'(env.axil.post_write(lane_address(s, WORD_PLAYBACK_ADDR), 32'd0));
      for (int x = 0; x < PLAYBACK_LENGTH; x++) begin
        for (int c = 0; c < 15; c++) begin
          int raw = env.fe.lanes[s].pedestal[c] + 20 * x + c;
          t = env.axil.post_write(lane_address(s, WORD_PLAYBACK_DATA), 32'(raw));
        end
      end
    end
    while (!t.done) env.wait_cycles(1);
  endtask

  virtual task body();
    bit [31:0] value;
    env.write(REG_IRQ_ENABLE, 32'h80);
    env.write(REG_TP_CONFIG, 32'd12 | (32'd3 << 16));
    env.write(REG_TP_REPEAT, 32'd3 | (32'd1 << 16));
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    load_playback();

    // test pulses at crossing 12 of orbits 0, 1 and 2 taint three gates; 21 gates in 3 and 4
    // and installs in 5; playback committed at 6 taints the gate of 6 begun at 5, and the
    // playback samples reach the gates up to the one begun at 8
    start_learning(learn_channels, 1);
    for (int orbit = 0; orbit < 16; orbit++) begin
      at_crossing(8);
      if (orbit == 0) env.write(REG_COMMAND, 32'h1);
      read_learning();
      read_bunch(learn_channels);
      if (orbit == 5) begin
        mark_first_install();
        env.write(REG_PLAYBACK_CONFIG, 32'h1 | (32'(PLAYBACK_LENGTH - 1) << 8));
        commit();
      end
      if (orbit == 7) begin
        env.write(REG_PLAYBACK_CONFIG, 32'h0);
        commit();
      end
      if (orbit % 4 == 3) accept();
    end
    require(discards_read >= 4, $sformatf(
            "DISCARD_COUNT %0d after three test pulses and playback in gates", discards_read));
    require(installs_read >= 2, $sformatf("INSTALL_COUNT %0d", installs_read));
    read_checked(REG_STICKY, value, 32'h80);
    require(value[STICKY_LEARN_DISCARD], "STICKY.learn_discard never read set");
    env.write(REG_STICKY, 32'h80);
    read_checked(REG_STICKY, value, 32'h80);
    learn(0, 1);
    pulses_and_accepts(3, 10);
  endtask
endclass

// An install and software writes meeting on one table word: the other channels of the word
// written while the first installs, and the installing entry itself around its install
class eb_test_bunch_table_meet extends eb_test_bunch;
  int learner = 18;
  int neighbours[$] = '{19, 20};
  int word_channels[$] = '{18, 19, 20};

  function new(eb_env env);
    super.new(env, "bunch_table_meet", 40);
    min_events = 4;
    learn_channels = '{18};
  endfunction

  virtual task body();
    bit [31:0] value;
    apply_all(word_channels, 1);
    commit();
    next_boundary();

    // k = 0 with one channel: every orbit from the second on installs 18
    start_learning(learn_channels, 0);
    watch_orbits(1, word_channels);
    mark_first_install();
    at_crossing(2);
    foreach (neighbours[i]) begin
      table_address(neighbours[i], 0, 1);
      for (int x = 0; x < knobs.orbit_length; x++) table_write(300 * (i + 1) - 7 * x);
    end
    foreach (word_channels[i]) table_read_channel(word_channels[i], knobs.orbit_length);
    foreach (neighbours[i]) bunch_word(neighbours[i], 1, 1);
    commit();
    watch_orbits(1, word_channels);
    accept();

    // the same entry written by software from two crossings before its own crossing number to
    // nine after, in varying phases, and read back three crossings later
    for (int i = 0; i < 12; i++) begin
      int x;
      int offset;
      int value_written;
      eb_axil_txn t;
      x = 4 + 3 * i;
      offset = i - 2;
      value_written = (i % 2 == 0 ? 1 : -1) * (1000 + 37 * i);
      at_crossing(x + offset - 1 + knobs.orbit_length);
      table_address(learner, x, 0);
      env.wait_front_end((x + offset + knobs.orbit_length) % knobs.orbit_length, (3 * i) % 15);
      t = env.axil.post_write(REG_TABLE_DATA, 32'(value_written));
      while (!t.done) env.wait_cycles(1);
      at_crossing(x + offset + 3 + knobs.orbit_length);
      read_checked(REG_TABLE_DATA, value, 32'h0);
    end
    watch_orbits(2, word_channels);
    require(installs_read >= 10, $sformatf("INSTALL_COUNT %0d", installs_read));
    require(env.axil.table_accesses >= 3 * knobs.orbit_length, $sformatf(
            "%0d TABLE_DATA accesses timed", env.axil.table_accesses));
    require(table_reads_checked >= 2 * knobs.orbit_length, $sformatf(
            "%0d TABLE_DATA reads checked in full", table_reads_checked));
    learn(0, 0);
    pulses_and_accepts(3, 12);
  endtask
endclass

// Reset in an install orbit, then learning again
class eb_test_bunch_reset extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_reset", 38);
    min_events = 4;
    learn_channels = '{9, 30};
  endfunction

  virtual task body();
    bit [31:0] value;
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    start_learning(learn_channels, 1);
    watch_orbits(2, learn_channels);

    // 9 installs in orbit 2
    at_crossing(19);
    env.wait_axil_idle();
    env.reset(3);
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();
    at_crossing(8);
    read_learning();
    read_bunch(learn_channels);
    read_checked(REG_LEARN_CONFIG, value);
    for (int w = 0; w < 2; w++) read_checked(REG_LEARN_MASK + 16'(4 * w), value);
    table_read_channel(9, knobs.orbit_length);
    require(installs_read == 0, $sformatf("INSTALL_COUNT %0d after reset", installs_read));

    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    start_learning(learn_channels, 1);
    watch_orbits(3, learn_channels);
    mark_first_install();
    watch_orbits(4, learn_channels);
    require(installs_read >= 2, $sformatf("INSTALL_COUNT %0d after learning again", installs_read));
    learn(0, 1);
    pulses_and_accepts(3, 12);
  endtask
endclass

// The first crossing after reset is a boundary: mask and enable written in the first open
// cycles start a gate there, and the first BCR discards it
class eb_test_bunch_first_orbit extends eb_test_bunch;
  function new(eb_env env);
    super.new(env, "bunch_first_orbit", 36);
    min_events = 4;
    learn_channels = '{11, 26};
  endfunction

  virtual task body();
    bit [31:0] value;
    bit [31:0] words[8];
    eb_axil_txn t;
    int first = learn_channels[0];

    // writes posted during the reset start in its first open cycle, well before T0(0) + 40
    env.wait_axil_idle();
    env.reset(3);
    foreach (words[w]) words[w] = '0;
    foreach (learn_channels[i]) words[learn_channels[i]/32][learn_channels[i]%32] = 1'b1;
    for (int w = 0; w < 2; w++) void'(env.axil.post_write(REG_LEARN_MASK + 16'(4 * w), words[w]));
    t = env.axil.post_write(REG_LEARN_CONFIG, 32'h1);
    while (!t.done) env.wait_cycles(1);

    // first orbit after reset, still at the reset length
    at_crossing(8);
    read_checked(REG_LEARN_STATUS, value);
    require(env.sb.last_expected[0] && env.sb.last_expected[15:8] == 8'(first), $sformatf(
            "LEARN_STATUS %08x expected in the first orbit, a gate of channel %0d wanted",
            env.sb.last_expected,
            first
            ));
    read_learning();
    read_bunch(learn_channels);

    // the first BCR restarts the crossing numbers, which discards that gate
    program_globals();
    program_channels();
    commit();
    synchronize();
    at_crossing(8);
    read_learning();
    require(discards_read >= 1, $sformatf(
            "DISCARD_COUNT %0d after the first BCR cut the first gate", discards_read));
    wait_lock();

    // once the lanes lock, both channels install and the correction applies
    apply_all(learn_channels, 1);
    commit();
    next_boundary();
    watch_orbits(4, learn_channels);
    mark_first_install();
    watch_orbits(3, learn_channels);
    require(installs_read >= 2, $sformatf("INSTALL_COUNT %0d after lock", installs_read));
    learn(0, 0);
    pulses_and_accepts(3, 12);
  endtask
endclass

// Software fill of whole channels, install by command, read-back and frames with the correction
class eb_test_bunch_table_fill extends eb_test_bunch;
  int fill_channels[$];

  function new(eb_env env);
    super.new(env, "bunch_table_fill", 50);
    min_events = 6;
    if (knobs.num_slices == 4) fill_channels = '{37};
    else fill_channels = '{37, 232};
  endfunction

  function int entry(int g, int x);
    case (x)
      1: return -4096;
      2: return 4095;
      3: return -1;
      default: return (x * 53 + g) % 301 - 150;
    endcase
  endfunction

  virtual task body();
    bit [31:0] value;
    int elsewhere = 15 * knobs.num_slices - 2;
    int absent = 15 * knobs.num_slices;

    foreach (fill_channels[i]) begin
      int g = fill_channels[i];
      table_address(g, 0, 1);
      for (int x = 0; x < knobs.orbit_length; x++) table_write(entry(g, x));
      table_read_channel(g, knobs.orbit_length);
      // byte strobes: bits 7:0, then bits 12:8 alone
      table_address(g, 5, 0);
      table_write(32'h0000_0055, 4'b0001);
      read_checked(REG_TABLE_DATA, value, 32'h0);
      table_write(32'h0000_1A00, 4'b0010);
      read_checked(REG_TABLE_DATA, value, 32'h0);
      bunch_word(g, 1, 1);
      read_checked(channel_address(g, WORD_BUNCH), value, 32'h0);
      require(value[BUNCH_INSTALL], "BUNCH.install did not read 1 while armed");
    end
    commit();
    next_boundary();
    mark_first_install();
    at_crossing(8);
    read_bunch(fill_channels);
    foreach (fill_channels[i]) begin
      read_checked(channel_address(fill_channels[i], WORD_BUNCH), value, 32'h0);
      require(value[BUNCH_INSTALLED], "BUNCH.installed not set by the armed install");
    end

    // table reads across the commit hold-off, which does not hold them
    env.write(REG_VETO, 32'd2);
    commit();
    env.wait_front_end(0, 0);
    table_address(fill_channels[0], 0, 1);
    repeat (12) read_checked(REG_TABLE_DATA, value, 32'h0);

    // the crossing number wraps from 4095 to 0
    table_address(elsewhere, 4094, 1);
    repeat (3) table_write(-77);
    read_checked(REG_TABLE_ADDR, value);
    table_address(elsewhere, 4094, 1);
    repeat (3) read_checked(REG_TABLE_DATA, value, 32'h0);

    // a channel that the build does not have answers SLVERR and leaves the address alone
    table_address(absent, 7, 1);
    table_write(123);
    env.read(REG_TABLE_DATA, value);
    read_checked(REG_TABLE_ADDR, value);

    pulses_and_accepts(6, 20);
    foreach (fill_channels[i]) table_read_channel(fill_channels[i], knobs.orbit_length);
    require(env.axil.table_accesses >= 3 * knobs.orbit_length * fill_channels.size(), $sformatf(
            "%0d TABLE_DATA accesses timed", env.axil.table_accesses));
    require(table_reads_checked >= knobs.orbit_length * fill_channels.size(), $sformatf(
            "%0d TABLE_DATA reads checked in full", table_reads_checked));
  endtask
endclass

function automatic eb_test_base create_bunch_test(string name, eb_env env);
  eb_test_bunch_learn       bunch_learn;
  eb_test_bunch_renumber    bunch_renumber;
  eb_test_bunch_length      bunch_length;
  eb_test_bunch_setup       bunch_setup;
  eb_test_bunch_taint       bunch_taint;
  eb_test_bunch_table_meet  bunch_table_meet;
  eb_test_bunch_reset       bunch_reset;
  eb_test_bunch_table_fill  bunch_table_fill;
  eb_test_bunch_first_orbit bunch_first_orbit;
  case (name)
    "bunch_learn": begin
      bunch_learn = new(env);
      return bunch_learn;
    end
    "bunch_renumber": begin
      bunch_renumber = new(env);
      return bunch_renumber;
    end
    "bunch_length": begin
      bunch_length = new(env);
      return bunch_length;
    end
    "bunch_setup": begin
      bunch_setup = new(env);
      return bunch_setup;
    end
    "bunch_taint": begin
      bunch_taint = new(env);
      return bunch_taint;
    end
    "bunch_table_meet": begin
      bunch_table_meet = new(env);
      return bunch_table_meet;
    end
    "bunch_reset": begin
      bunch_reset = new(env);
      return bunch_reset;
    end
    "bunch_table_fill": begin
      bunch_table_fill = new(env);
      return bunch_table_fill;
    end
    "bunch_first_orbit": begin
      bunch_first_orbit = new(env);
      return bunch_first_orbit;
    end
    default: return null;
  endcase
endfunction
