// Directed corner cases of the oversampled input mode

localparam bit [15:0] OS_INPUT_MODE = 16'h008C;

// Mode of every crossing, followed from the commits of the model and the mode writes of the
// test, and the pair rules checked on the model's result words of every crossing
class eb_os_monitor;
  eb_env         env;
  int            channels;
  int            pairs;
  int            veto                          = 2;
  bit            running;

  // mode of every crossing
  bit            mode_shadow;
  bit            mode_active;
  longint        commits_seen;
  longint        last_seq                      = -1;
  longint        ring_seq              [4096];
  bit            ring_mode             [4096];
  longint        ring_t0               [4096];
  longint        accept_seq            [   $];

  // result words
  longint        scanned                       = -1;
  longint        last_id               [ 240];
  longint        own_id_before         [ 240];
  longint        set_boundary                  = -1;
  longint        crossings_scanned;
  longint        os_crossings;
  longint        pairs_compared;
  longint        excused;
  longint        timed_words;
  longint        partner_own_ids;
  int            errors;
  string         first_error;

  // frame flags seen at the ports
  int            word_index;
  bit     [15:0] header;
  longint        frames_flagged;
  longint        frames_plain;
  int            first_flagged_crossing        = -1;

  function new(eb_env env);
    this.env = env;
    channels = 15 * env.knobs.num_slices;
    pairs = env.knobs.num_slices / 2;
    clear();
  endfunction

  function void clear();
    foreach (ring_seq[i]) ring_seq[i] = -1;
    foreach (last_id[g]) last_id[g] = -1000;
    foreach (own_id_before[g]) own_id_before[g] = -1000;
    mode_shadow = 0;
    mode_active = 0;
    last_seq = -1;
    scanned = -1;
    set_boundary = -1;
    accept_seq.delete();
  endfunction

  function void error(string text);
    errors++;
    if (first_error == "") first_error = text;
    env.sb.note(text);
  endfunction

  task start();
    if (running) return;
    running = 1;
    commits_seen = eb_model_stat(env.sb.model, STAT_COMMITS);
    fork
      forever begin
        @(env.sampled);
        update();
      end
    join_none
  endtask

  function void mode_written(bit oversampled);
    mode_shadow = oversampled;
  endfunction

  // 1 oversampled, 0 normal, -1 unknown
  function int mode_of(longint seq);
    if (seq < 0 || ring_seq[seq&4095] != seq) return -1;
    return int'(ring_mode[seq&4095]);
  endfunction

  // crossing of an edge of the testbench, -1 when it is no longer known
  function longint seq_at_cycle(longint cycle);
    for (longint s = last_seq; s >= 0 && s > last_seq - 4000; s--) begin
      if (ring_seq[s&4095] != s) return -1;
      if (ring_t0[s&4095] <= cycle) return s;
    end
    return -1;
  endfunction

  function void update();
    longint seq = eb_model_seq(env.sb.model);
    sample_frame();
    if (seq < 0) begin
      clear();
      commits_seen = eb_model_stat(env.sb.model, STAT_COMMITS);
      return;
    end
    if (seq != last_seq) begin
      longint commits = eb_model_stat(env.sb.model, STAT_COMMITS);
      if (commits != commits_seen) begin
        commits_seen = commits;
        mode_active  = mode_shadow;
      end
      ring_seq[seq&4095] = seq;
      ring_mode[seq&4095] = mode_active;
      ring_t0[seq&4095] = env.cycle;
      last_seq = seq;
      while (scanned < seq - 9) begin
        scanned++;
        scan(scanned);
      end
    end
    if (env.port.l1a_strobe === 1'b1 && eb_model_ports_closed(env.sb.model) == 0)
      accept_seq.push_back(seq);
  endfunction

  function void sample_frame();
    bit [7:0] flags;
    if (env.port.lane_sof === 1'b1) begin
      word_index = 0;
      header = env.port.tower_data[15:0];
      return;
    end
    word_index++;
    if (word_index != 13 || header[3]) return;
    flags = env.port.tower_data[7:0];
    for (int t = 1; t < 3 * env.knobs.num_slices / 4; t++)
    if (env.port.tower_data[16*t+4] !== flags[4])
      error($sformatf(
            "frame %04x: oversampled flag of tower lane %0d differs from lane 0", header, t));
    if (flags[4]) begin
      frames_flagged++;
      if (first_flagged_crossing < 0) first_flagged_crossing = int'(header[15:4]);
    end else frames_plain++;
  endfunction

  function void scan(longint n);
    int mode = mode_of(n);
    if (eb_model_result(env.sb.model, n, channels - 1) < 0) return;
    crossings_scanned++;

    // a mode-setting commit: the partners' own identifications before it
    if (mode == 1 && mode_of(n - 1) == 0) begin
      set_boundary = n;
      for (int g = 0; g < channels; g++) own_id_before[g] = last_id[g];
    end

    if (mode == 1) begin
      os_crossings++;
      for (int p = 0; p < pairs; p++) for (int c = 0; c < 15; c++) check_pair(n, 30 * p + c);
    end

    for (int g = 0; g < channels; g++) begin
      int word = eb_model_result(env.sb.model, n, g);
      if (word < 0 || !word[10]) continue;
      if (n - last_id[g] <= veto)
        error($sformatf(
              "channel %0d identified at crossing seq %0d and %0d, inside a veto window of %0d",
              g,
              last_id[g],
              n,
              veto
              ));
      if (mode == 0 && (g / 15) % 2 == 1) partner_own_ids++;
      last_id[g] = n;
    end
  endfunction

  function void check_pair(longint n, int g);
    int primary = eb_model_result(env.sb.model, n, g);
    int partner = eb_model_result(env.sb.model, n, g + 15);
    bit id = primary[10];
    bit id_partner = partner[10];
    bit mid_partner = partner[14];
    bit timed = partner[5];
    pairs_compared++;
    if ((partner & 'hBBC0) != 0 || (!timed && (partner & 'h1F) != 0) || (timed && !id_partner) ||
        (mid_partner && id_partner))
      error($sformatf(
            "time word %04x of channel %0d at crossing seq %0d is malformed", partner, g + 15, n));
    if (timed) timed_words++;
    if (mid_partner || id_partner == id) return;
    if (!id_partner && set_boundary >= 0 && n >= set_boundary && n <= own_id_before[g+15] + veto)
      excused++;
    else
      error($sformatf(
            "crossing seq %0d: primary %0d id %0d, partner id %0d with its mask clear (mode set at %0d, partner's own identification at %0d)",
            n,
            g,
            id,
            id_partner,
            set_boundary,
            own_id_before[g+15]
            ));
  endfunction

  function string verdict();
    if (errors != 0) return $sformatf("%0d pair or veto errors, first: %s", errors, first_error);
    if (crossings_scanned == 0) return "no result words scanned";
    return "";
  endfunction
endclass

class eb_test_os_corner extends eb_test_base;
  eb_os_monitor monitor;
  int           pairs;
  longint       seq_offset;
  bit           mode_at_setup     = 1;
  int           veto              = 2;
  int           locked_lanes [$];
  string        missing;
  int           checked;

  function new(eb_env env, string name);
    super.new(env, name);
    pairs = knobs.num_slices / 2;
    knobs.orbit_length = 40;
    env.fe.orbit_length = 40;
    knobs.noise_sigma = 0;
    env.fe.oversampled = 1;
    env.fe.late_delay = 0;
    monitor = new(env);
    min_events = 0;
    for (int p = 0; p < pairs; p++) begin
      int on_time = $urandom_range(0, 6);
      skew_pair(p, on_time, on_time + 7 + $urandom_range(0, 1));
    end
  endfunction

  // the late lane sent as soon as it is sampled, 7 or 8 cycles after the on-time lane
  function void skew_pair(int p, int on_time, int late);
    env.fe.lanes[2*p].skew = on_time;
    env.fe.lanes[2*p+1].skew = late;
    knobs.skew[2*p] = on_time;
    knobs.skew[2*p+1] = late;
  endfunction

  function void require(bit condition, string what);
    if (condition || missing != "") return;
    missing = what;
    env.sb.note($sformatf("requirement of the test not met: %s", what));
  endfunction

  function void expect_word(string what, int seen, int expected, int mask = 'hFFFF);
    checked++;
    if (seen < 0)
      env.sb.error(what, $sformatf("%04x", expected & mask), "no result word in the model");
    else if (((seen ^ expected) & mask) != 0)
      env.sb.error(what, $sformatf("%04x (bits %04x)", expected & mask, mask), $sformatf(
                   "%04x", seen));
  endfunction

  task program_globals();
    super.program_globals();
    if (veto != 2) env.write(REG_VETO, 32'(veto));
    if (mode_at_setup) set_mode(1);
  endtask

  task set_mode(bit oversampled);
    env.write(OS_INPUT_MODE, 32'(oversampled));
    monitor.mode_written(oversampled);
  endtask

  task wait_lanes();
    int waited = 0;
    while (waited < 4 * knobs.orbit_length + 8) begin
      int locked = 1;
      foreach (locked_lanes[i])
      if (eb_model_lane_state(env.sb.model, locked_lanes[i]) != 2) locked = 0;
      if (locked) break;
      run_crossings(1);
      waited++;
    end
    run_crossings(2);
  endtask

  // setup for lanes that may not all lock
  task setup_os();
    env.reset(6);
    program_globals();
    program_channels();
    commit();
    synchronize();
    if (locked_lanes.size() == 0)
      for (int s = 0; s < knobs.num_slices; s++) locked_lanes.push_back(s);
    wait_lanes();
    check_stop();
    do env.wait_cycles(1); while (env.fe.phase != 7);
    seq_offset = env.fe.seq - eb_model_seq(env.sb.model);
  endtask

  virtual task run();
    monitor.veto = veto;
    monitor.start();
    setup_os();
    body();
    finish_os();
  endtask

  // An event of the large build takes more than 360 beats, longer than the quiet time of the
  // drain, so the stream gets some crossings to finish the last one.
  task finish_os();
    run_crossings(40);
    drain();
    read_readout_status();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    $display(
        "%s: %0d crossings scanned, %0d oversampled, %0d pairs compared, %0d timed, %0d excused after a mode-setting commit, %0d own identifications of partners, frames %0d oversampled and %0d normal, %0d words checked by the test",
        name, monitor.crossings_scanned, monitor.os_crossings, monitor.pairs_compared,
        monitor.timed_words, monitor.excused, monitor.partner_own_ids, monitor.frames_flagged,
        monitor.frames_plain, checked);
    if (failure == "" && monitor.verdict() != "") failure = monitor.verdict();
    if (failure == "" && env.sb.mismatches() == 0 && missing != "") failure = missing;
    report();
  endtask

  // Pulse on primary g whose on-time peak falls on aligned crossing n, shifted by shift steps
  // (4 a ns), for a channel of the given coarse delay
  function void pulse(int g, longint n, int amplitude = 3000, int shift = 0, int delay = 0);
    longint first = n - delay - 2 + seq_offset;
    if (env.fe.seq >= first) begin
      env.sb.error($sformatf("pulse on channel %0d for crossing seq %0d", g, n),
                   "placed ahead of its samples", $sformatf("front end at %0d", env.fe.seq));
      return;
    end
    env.fe.add_pulse(g, first, 40 + shift, amplitude);
  endfunction

  // raw codes of a late-lane channel from crossing n on, above its pedestal
  function void late_samples(int g, longint n, int heights[$]);
    foreach (heights[i])
    env.fe.set_sample(g, n + i + seq_offset, env.fe.lanes[g/15].pedestal[g%15] + heights[i]);
  endfunction

  // an accept whose central crossing is n, at the default readout latency
  task accept_for(longint n);
    while (!(eb_model_seq(
        env.sb.model
    ) == n + 40 && eb_model_phase(
        env.sb.model
    ) == 2)) begin
      if (eb_model_seq(env.sb.model) > n + 40) begin
        env.sb.error($sformatf("accept for central crossing seq %0d", n), "in time", "too late");
        return;
      end
      env.wait_cycles(1);
      check_stop();
    end
    accept();
  endtask

  task accepts_for(longint centrals[$]);
    centrals.sort();
    foreach (centrals[i]) accept_for(centrals[i]);
  endtask

  function int word(longint n, int g);
    return eb_model_result(env.sb.model, n, g);
  endfunction

  task wait_model(longint n);
    while (eb_model_seq(
        env.sb.model
    ) < n + 10) begin
      env.wait_cycles(15);
      check_stop();
    end
  endtask

  // phase 0 of a crossing number of the model
  task at_model_crossing(int x);
    while (!(eb_model_crossing(
        env.sb.model
    ) == x && eb_model_phase(
        env.sb.model
    ) == 0)) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // commit in mid-orbit, so that it takes effect at the next boundary, which it returns
  task commit_next(output longint boundary);
    commit();
    boundary = eb_model_seq(env.sb.model) + (knobs.orbit_length - eb_model_crossing(env.sb.model));
  endtask

  task mode_commit(bit oversampled, output longint boundary);
    at_model_crossing(4);
    set_mode(oversampled);
    commit_next(boundary);
  endtask

  // a partner that its primary identified and timed
  function bit timed_pair(longint n, int g);
    int primary = word(n, g);
    int partner = word(n, g + 15);
    return primary >= 0 && partner >= 0 && primary[10] && partner[10] && partner[5] && !partner[14];
  endfunction

  // a partner neither identified nor timed, with its own mask set
  function bit masked_pair(longint n, int g);
    int partner = word(n, g + 15);
    return partner >= 0 && partner[14] && !partner[10] && !partner[5] && (partner & 'h1F) == 0;
  endfunction
endclass

// Software mask of partner channels, parity errors on the late lane and an unlocked late lane
class eb_test_os_late_errors extends eb_test_os_corner;
  localparam int Offsets[5] = '{-5, -4, -3, 0, 3};
  localparam int EndOffsets[5] = '{1, 2, 3, 4, 6};
  longint masked_from      [240];
  longint masked_to        [240];
  int     reference_primary[240];
  int     reference_partner[240];
  longint pulses           [  $];  // crossing * 256 + primary channel
  int     masked_pulses;
  int     clean_pulses;
  int     masks_checked;

  function new(eb_env env);
    super.new(env, "os_late_errors");
    min_events = 7;
    foreach (masked_from[g]) masked_from[g] = -1;
  endfunction

  function bit masked(int partner, longint n);
    return masked_from[partner] >= 0 && n >= masked_from[partner] && n <= masked_to[partner];
  endfunction

  function bit window_masked(int partner, longint n);
    for (longint m = n - 3; m <= n + 3; m++) if (masked(partner, m)) return 1;
    return 0;
  endfunction

  function void add(int g, longint n);
    pulse(g, n);
    pulses.push_back(n * 256 + g);
  endfunction

  // mid' of every crossing near the ends of a masked range
  function void check_edges(int partner, longint middle);
    for (longint n = middle - 6; n <= middle + 6; n++) begin
      int w = word(n, partner);
      expect_word($sformatf(
                  "mid' of partner %0d at crossing seq %0d (masked late samples %0d to %0d)",
                  partner,
                  n,
                  masked_from[partner],
                  masked_to[partner]
                  ), w, window_masked(partner, n) ? 'h4000 : 0, 'h4000);
      masks_checked++;
    end
  endfunction

  function void check_pulse(longint n, int g);
    int primary = word(n, g);
    int partner = word(n, g + 15);
    string where = $sformatf("crossing seq %0d, primary %0d", n, g);
    expect_word({"primary word beside late errors, ", where}, primary, reference_primary[g]);
    if (window_masked(g + 15, n)) begin
      expect_word({"time word of a masked late window, ", where}, partner, 'h4000);
      masked_pulses++;
    end else begin
      expect_word({"time word of a clean late window, ", where}, partner, reference_partner[g+15]);
      clean_pulses++;
    end
  endfunction

  virtual task body();
    longint first;
    longint second;
    longint cleared;
    longint reference;
    int lost_lane = knobs.num_slices > 2 ? 3 : -1;

    // errors from boundary first on
    at_model_crossing(4);
    for (int c = 0; c < 5; c++) env.write(channel_address(15 + c, WORD_ALIGN), 32'h100);
    commit_next(first);
    for (int c = 0; c < 5; c++) begin
      masked_from[15+c] = first;
      masked_to[15+c]   = first + knobs.orbit_length - 1;
    end
    for (int p = 0; p < pairs; p++) begin
      for (int c = 0; c < 15; c++) add(30 * p + c, first + Offsets[c%5]);
      if (p == 1) begin
        for (int c = 0; c < 15; c++) begin
          masked_from[45+c] = first;
          masked_to[45+c]   = first + 2 * knobs.orbit_length - 1;
        end
      end else begin
        for (int c = 10; c < 15; c++) begin
          env.fe.lanes[2*p+1].inject_parity(first + seq_offset, c);
          masked_from[30*p+15+c] = first;
          masked_to[30*p+15+c]   = first + 100000;
        end
      end
    end

    // the late lane of pair 1 loses its words from the marker of the boundary on
    env.wait_front_end(0, 0);
    require(env.fe.next_seq() == first + seq_offset, "front end and boundary out of step");
    if (lost_lane > 0) env.fe.lanes[lost_lane].lost = 1;
    at_model_crossing(4);
    if (lost_lane > 0) env.fe.lanes[lost_lane].lost = 0;

    // software mask lifted at the next boundary, pulses near both ends
    for (int c = 0; c < 5; c++) env.write(channel_address(15 + c, WORD_ALIGN), 32'h0);
    commit_next(second);
    require(second == first + knobs.orbit_length, "the unmask commit missed its boundary");
    for (int c = 0; c < 5; c++) add(c, second + EndOffsets[c]);
    for (int c = 5; c < 10; c++) add(30 + c, first + 2 * knobs.orbit_length + EndOffsets[c-5]);
    accepts_for('{first - 4, first, first + 3, second + 2, second + 3,
                first + 2 * knobs.orbit_length + 2});
    wait_model(first + 2 * knobs.orbit_length + 8);
    for (int c = 0; c < 5; c++) begin
      check_edges(15 + c, first);
      check_edges(15 + c, second);
    end
    for (int c = 0; c < 15; c++) check_edges(45 + c, first);
    for (int c = 5; c < 10; c++) check_edges(45 + c, first + 2 * knobs.orbit_length);
    for (int p = 0; p < pairs; p++) if (p != 1) check_edges(30 * p + 25, first);

    // flags cleared, then every primary once more with clean late lanes as the reference
    clear_channel_flags();
    cleared = eb_model_seq(env.sb.model) + 1;
    foreach (masked_to[g]) if (masked_to[g] > first + 1000) masked_to[g] = cleared;
    reference = cleared + 12;
    for (int p = 0; p < pairs; p++) for (int c = 0; c < 15; c++) pulse(30 * p + c, reference);
    wait_model(reference);
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++) begin
        int g = 30 * p + c;
        reference_primary[g] = word(reference, g);
        reference_partner[g+15] = word(reference, g + 15);
        require(timed_pair(reference, g), $sformatf(
                "channel %0d is not timed with clean late samples (primary %04x, partner %04x)",
                g,
                word(
                    reference, g
                ),
                word(
                    reference, g + 15
                )
                ));
      end
    foreach (pulses[i]) check_pulse(pulses[i] / 256, int'(pulses[i] % 256));
    accept_for(reference);

    $display("%s: %0d pulses with a masked late window, %0d clean, %0d crossings checked for mid'",
             name, masked_pulses, clean_pulses, masks_checked);
    require(masked_pulses >= 10, "fewer than 10 pulses with a masked late window");
    require(clean_pulses >= 10, "fewer than 10 pulses with a clean late window next to errors");
    require(lost_lane < 0 || eb_model_stat(env.sb.model, STAT_LANE_ERRORS) > 0,
            "the lost late lane gave no lane error");
  endtask
endclass

// Late lanes at the edge of the skew window, and late words sent one crossing later
class eb_test_os_skew extends eb_test_os_corner;
  int reference_primary[15];
  int reference_partner[15];
  int compared;

  function new(eb_env env);
    super.new(env, "os_skew");
    min_events = 2;

    // late lane of pair 0 at 14 cycles, of pair 1 at 15
    skew_pair(0, 6, 14);
    skew_pair(1, 7, 15);
    for (int s = 0; s < knobs.num_slices; s++) if (s != 3) locked_lanes.push_back(s);
  endfunction

  // every primary at crossing n, the peak from -6 to +6 ns of the on-time instant
  function void pulses(longint n, int delay);
    for (int p = 0; p < pairs; p++)
    for (int c = 0; c < 15; c++) pulse(30 * p + c, n, 2000 + 200 * c, 12 * (c % 5 - 2), delay);
  endfunction

  task check_lane(int lane, int state, int skew, bit error);
    bit [31:0] value;
    env.read(lane_address(lane, WORD_LANE_STATUS), value);
    require(value[1:0] == 2'(state) && (state != 2 || value[7:4] == 4'(skew)), $sformatf(
            "lane %0d: status %08x, expected state %0d skew %0d", lane, value, state, skew));
    env.read(lane_address(lane, WORD_LANE_STICKY), value);
    require(value[0] == error, $sformatf(
            "lane %0d: sticky lane error %0d, expected %0d", lane, value[0], error));
  endtask

  task compare(longint n, string arrangement);
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++) begin
        int g = 30 * p + c;
        expect_word($sformatf("primary %0d at crossing seq %0d, %s", g, n, arrangement), word(n, g),
                    reference_primary[c]);
        expect_word($sformatf(
                    "time word of partner %0d at crossing seq %0d, %s", g + 15, n, arrangement),
                    word(n, g + 15), reference_partner[c]);
        compared++;
      end
  endtask

  virtual task body();
    longint n;
    longint boundary;
    eb_axil_txn t;

    check_lane(1, 2, 14, 0);
    check_lane(3, 0, 0, 1);
    n = eb_model_seq(env.sb.model) + 6;
    pulses(n, 0);
    wait_model(n);
    for (int c = 0; c < 15; c++) begin
      reference_primary[c] = word(n, c);
      reference_partner[c] = word(n, c + 15);
      require(timed_pair(n, c), $sformatf("channel %0d not timed with its late lane at 14 cycles", c
              ));
      require(word(n, 30 + c) == reference_primary[c], $sformatf(
              "primary %0d changed by its late lane at 15 cycles", 30 + c));
      require(masked_pair(n, 30 + c), $sformatf(
              "partner %0d identified or timed with its late lane at 15 cycles", 45 + c));
    end
    for (int p = 2; p < pairs; p++) begin
      for (int c = 0; c < 15; c++) begin
        expect_word($sformatf(
                    "primary %0d, late lane skew %0d", 30 * p + c, env.fe.lanes[2*p+1].skew), word(
                    n, 30 * p + c), reference_primary[c]);
        expect_word($sformatf(
                    "partner %0d, late lane skew %0d", 30 * p + c + 15, env.fe.lanes[2*p+1].skew),
                    word(n, 30 * p + c + 15), reference_partner[c]);
      end
    end
    accept_for(n);
    run_crossings(40);
    drain();

    // on-time lanes at 7 to 14 cycles, the late words a crossing later at 0 to 7 cycles, and
    // the partners one crossing of coarse delay below their primaries
    env.fe.late_delay = 1;
    skew_pair(0, 10, 3);
    skew_pair(1, 14, 7);
    for (int p = 2; p < pairs; p++) begin
      int on_time = $urandom_range(7, 14);
      skew_pair(p, on_time, on_time + 7 + $urandom_range(0, 1) - 15);
    end
    locked_lanes.delete();
    setup_os();
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++) begin
        int delay = p == 1 ? 2 : 1;
        void'(env.axil.post_write(channel_address(30 * p + c, WORD_ALIGN), 32'(delay)));
        t = env.axil.post_write(channel_address(30 * p + c + 15, WORD_ALIGN), 32'(delay - 1));
      end
    while (!t.done) env.wait_cycles(1);
    commit_next(boundary);
    n = boundary + 8;
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++)
        pulse(30 * p + c, n, 2000 + 200 * c, 12 * (c % 5 - 2), p == 1 ? 2 : 1);
    wait_model(n);
    check_lane(1, 2, 3, 0);
    check_lane(3, 2, 7, 0);
    compare(n, "late words a crossing later");
    accept_for(n);
    require(compared == 15 * pairs, "not every pair compared in the delayed arrangement");
  endtask
endclass

// Coefficient sets by train position: crossings whose set differs from the one before are
// untimed
class eb_test_os_set_change extends eb_test_os_corner;
  eb_set_tracker tracker;
  int            changes;
  int            steady;

  function new(eb_env env);
    super.new(env, "os_set_change");
    tracker = new(env);
    min_events = 4;
  endfunction

  // the positions count from reset on
  virtual task run();
    tracker.start();
    super.run();
  endtask

  // trains at crossings 1 to 8, 11 to 14 and 17 to 24 of the orbit
  function bit filled(int x);
    return (x >= 1 && x <= 8) || (x >= 11 && x <= 14) || (x >= 17 && x <= 24);
  endfunction

  virtual task body();
    eb_axil_txn t;
    longint boundary;
    longint orbit;
    int pulse_count[240];
    bit [31:0] word_bits[2];

    // sets 1 to 3 of the two first pairs, the primaries and partners alike
    for (int g = 0; g < 60; g++) begin
      for (int k = 1; k <= 3; k++) begin
        int a[5] = env.fe.coefficients;
        a[0] = a[0] - 12 * k;
        a[1] = a[1] + 5 * k;
        a[3] = a[3] + 7 * k;
        a[4] = a[4] - 4 * k;
        void'(env.axil.post_write(
            set_address(g, k, SET_WORD_COEF01), 32'(a[0] & 'h3FF) | (32'(a[1] & 'h3FF) << 16)
        ));
        void'(env.axil.post_write(
            set_address(g, k, SET_WORD_COEF23), 32'(a[2] & 'h3FF) | (32'(a[3] & 'h3FF) << 16)
        ));
        t = env.axil.post_write(set_address(g, k, SET_WORD_COEF4), 32'(a[4] & 'h3FF));
      end
    end
    while (!t.done) env.wait_cycles(1);
    tracker.start();
    for (int w = 0; w < 2; w++) begin
      word_bits[w] = '0;
      for (int b = 0; b < 32; b++)
      if (32 * w + b < knobs.orbit_length) word_bits[w][b] = !filled(32 * w + b);
      env.write(REG_BUNCH_PATTERN + 16'(4 * w), word_bits[w]);
      tracker.pattern_written(w, word_bits[w]);
    end
    env.write(REG_SET_LIMITS, limits_word(2, 5, 0));
    tracker.limits_written(limits_word(2, 5, 0));
    at_model_crossing(4);
    commit_next(boundary);

    // one pulse a channel at every crossing number from 1 to 27 of the orbit after next
    orbit = boundary + knobs.orbit_length;
    for (int x = 1; x <= 27; x++) pulse(x < 15 ? x : 15 + x, orbit + x);
    accepts_for('{orbit + 1, orbit + 2, orbit + 3, orbit + 15});
    wait_model(orbit + 27);
    for (int x = 1; x <= 27; x++) begin
      int g = x < 15 ? x : 15 + x;
      longint n = orbit + x;
      int set_now = tracker.set_of(n);
      int set_before = tracker.set_of(n - 1);
      int partner = word(n, g + 15);
      string where = $sformatf(
          "crossing %0d (position %0d, sets %0d then %0d), primary %0d",
          x,
          tracker.position_of(
              n
          ),
          set_before,
          set_now,
          g
      );
      require(set_now >= 0 && set_before >= 0, {"sets unknown at ", where});
      require(word(n, g) >= 0 && word(n, g) & 'h400, {"primary not identified at ", where});
      if (set_now != set_before) begin
        expect_word({"time word across a set change, ", where}, partner, 'h0400);
        changes++;
      end else begin
        expect_word({"time word inside one set, ", where}, partner, 'h0420, 'hFFE0);
        steady++;
      end
    end
    $display("%s: %0d pulses across a set change, %0d inside one set", name, changes, steady);
    require(changes == 9, $sformatf("%0d set changes under pulses, 9 expected", changes));
    require(steady >= 10, $sformatf("%0d pulses inside one set", steady));
    require(tracker.verdict() == "", tracker.verdict());
  endtask
endclass

// The bunch-position correction applied to one channel of a pair, then to both
class eb_test_os_corr_one extends eb_test_os_corner;
  longint applied_from[240];
  int     untimed;
  int     timed;
  int     table_reads;

  function new(eb_env env);
    super.new(env, "os_corr_one");
    min_events = 3;
    foreach (applied_from[g]) applied_from[g] = -1;
  endfunction

  function bit applied(int g, longint n);
    return applied_from[g] >= 0 && n >= applied_from[g];
  endfunction

  function void check(longint n, int g);
    bit a = applied(g + 15, n - 1);
    bit b = applied(g, n);
    bit c = applied(g + 15, n);
    int partner = word(n, g + 15);
    string where = $sformatf(
        "crossing seq %0d, primary %0d, correction on a b c %0d%0d%0d", n, g, a, b, c
    );
    require(word(n, g) >= 0 && word(n, g) & 'h400, {"primary not identified at ", where});
    if (a == b && b == c) begin
      expect_word({"time word with the correction on all or none, ", where}, partner, 'h0420,
                  'hFFE0);
      timed++;
    end else begin
      expect_word({"time word with the correction on one channel, ", where}, partner, 'h0400);
      untimed++;
    end
  endfunction

  virtual task body();
    longint first;
    longint second;
    int group_primary[3] = '{3, 4, 5};
    int group_partner[3] = '{8, 9, 10};
    int first_offsets[3][2] = '{'{-6, 8}, '{-1, 16}, '{0, 24}};
    int second_offsets[3][2] = '{'{-1, 10}, '{0, 18}, '{1, 26}};
    int channels[$];

    // small table entries on the channels of both groups
    for (int p = 0; p < 2 && p < pairs; p++)
      for (int i = 0; i < 3; i++) begin
        channels.push_back(30 * p + group_primary[i]);
        channels.push_back(30 * p + group_partner[i]);
      end
    foreach (channels[i]) begin
      for (int k = 0; k < 2; k++) begin
        int g = channels[i] + 15 * k;
        env.write(REG_TABLE_ADDR, 32'(g & 'hFF) << 16 | (32'd1 << TABLE_INCREMENT));
        for (int x = 0; x < knobs.orbit_length; x++) begin
          eb_axil_txn t = env.axil.post_write(REG_TABLE_DATA, 32'(6 + x % 3));
          if (x == knobs.orbit_length - 1) while (!t.done) env.wait_cycles(1);
        end
      end
    end

    // the first entries read back, so the answer of every written table crosses to the registers
    foreach (channels[i]) begin
      for (int k = 0; k < 2; k++) begin
        int g = channels[i] + 15 * k;
        env.write(REG_TABLE_ADDR, 32'(g & 'hFF) << 16 | (32'd1 << TABLE_INCREMENT));
        for (int x = 0; x < 3; x++) begin
          bit [31:0] value;
          env.read(REG_TABLE_DATA, value);
          require(value == 32'(6 + x), $sformatf(
                  "table entry (%0d, %0d) reads %0d, written %0d", g, x, value, 6 + x));
          table_reads++;
        end
      end
    end

    // one channel of each pair first: the primary in one group, the partner in the other
    at_model_crossing(4);
    foreach (channels[i]) begin
      int g = channels[i];
      int target = (g % 30 < 6) ? g : g + 15;
      env.write(channel_address(target, WORD_BUNCH), 32'h3);
    end
    commit_next(first);
    foreach (channels[i]) begin
      int g = channels[i];
      int slot = g % 30 < 6 ? g % 30 - 3 : g % 30 - 8;
      applied_from[(g%30<6)?g : g+15] = first;
      for (int j = 0; j < 2; j++) pulse(g, first + first_offsets[slot][j]);
    end

    // then the other channel of each pair
    at_model_crossing(4);
    foreach (channels[i]) begin
      int g = channels[i];
      int target = (g % 30 < 6) ? g + 15 : g;
      env.write(channel_address(target, WORD_BUNCH), 32'h3);
    end
    commit_next(second);
    foreach (channels[i]) begin
      int g = channels[i];
      int slot = g % 30 < 6 ? g % 30 - 3 : g % 30 - 8;
      applied_from[(g%30<6)?g+15 : g] = second;
      for (int j = 0; j < 2; j++) pulse(g, second + second_offsets[slot][j]);
    end
    accepts_for('{first + 8, second, second + 10});
    wait_model(second + 27);
    foreach (channels[i]) begin
      int g = channels[i];
      int slot = g % 30 < 6 ? g % 30 - 3 : g % 30 - 8;
      for (int j = 0; j < 2; j++) begin
        check(first + first_offsets[slot][j], g);
        check(second + second_offsets[slot][j], g);
      end
    end
    $display(
        "%s: %0d pulses with the correction on one channel of the pair, %0d on all or none, %0d table entries read back",
        name, untimed, timed, table_reads);
    require(untimed >= 8, $sformatf("%0d pulses with the correction on one channel", untimed));
    require(timed >= 8, $sformatf("%0d pulses with the correction on all or none", timed));
  endtask
endclass

// Mode commits in both directions, with a partner that identified on its own samples just
// before the oversampled mode starts
class eb_test_os_mode_commit extends eb_test_os_corner;
  int example_seen;

  function new(eb_env env);
    super.new(env, "os_mode_commit");
    veto = 3;
    mode_at_setup = 0;
    min_events = 4;
  endfunction

  // pulses on the other primaries from three crossings before the boundary to three after
  function void around(longint boundary);
    for (int p = 0; p < pairs; p++)
    for (int c = 2; c <= 8; c++) pulse(30 * p + c, boundary + c - 5, 2500, 6 * (c % 3));
  endfunction

  virtual task body();
    longint set;
    longint cleared;
    int heights[$] = '{200, 1200, 5000, 1200, 200, 0, 0};

    // into the oversampled mode: the partner's own pulse at B-1, the primary's at B+1
    at_model_crossing(4);
    set_mode(1);
    commit_next(set);
    for (int p = 0; p < pairs; p++) begin
      late_samples(30 * p + 15, set - 3, heights);
      pulse(30 * p, set + 1);
      pulse(30 * p, set + 12);
    end
    around(set);
    fork
      accepts_for('{set - 1, set + 1});
    join_none
    wait_model(set + 12);
    for (int p = 0; p < pairs; p++) begin
      int g = 30 * p;
      int partner_before = word(set - 1, g + 15);
      int primary_after = word(set + 1, g);
      int partner_after = word(set + 1, g + 15);
      string where = $sformatf("pair %0d, mode set at crossing seq %0d", p, set);
      require(monitor.mode_of(set) == 1 && monitor.mode_of(set - 1) == 0, {
              "mode change not at the boundary, ", where});
      expect_word({"partner's own identification at B-1, ", where}, partner_before, 'h0400, 'h0400);
      expect_word({"primary at B+1, ", where}, primary_after, 'h0400, 'h0400);
      expect_word({"partner at B+1, counter still running, ", where}, partner_after, 'h0000);
      if (partner_before >= 0 && partner_before[10] && primary_after >= 0 && primary_after[10] &&
          partner_after == 0)
        example_seen++;
      require(timed_pair(set + 12, g), {"pair not timed once the counter ran out, ", where});
    end

    // back to normal mode: the partner's counter loaded by a copied identification at B-1 holds
    // off its own candidate at B+1
    at_model_crossing(4);
    set_mode(0);
    commit_next(cleared);
    for (int p = 0; p < pairs; p++) begin
      pulse(30 * p, cleared - 1);
      late_samples(30 * p + 15, cleared - 1, heights);
    end
    around(cleared);
    fork
      accepts_for('{cleared - 1, cleared + 1});
    join_none
    wait_model(cleared + 8);
    for (int p = 0; p < pairs; p++) begin
      int g = 30 * p;
      string where = $sformatf("pair %0d, mode cleared at crossing seq %0d", p, cleared);
      require(monitor.mode_of(cleared) == 0 && monitor.mode_of(cleared - 1) == 1, {
              "mode change not at the boundary, ", where});
      expect_word({"partner copying the primary at B-1, ", where}, word(cleared - 1, g + 15),
                  'h0400, 'h0400);
      expect_word({"partner's own candidate at B+1 under its counter, ", where}, word(
                  cleared + 1, g + 15), 'h0800, 'h0C00);
    end
    run_crossings(40);
    $display(
        "%s: the example of a partner identified at B-1 and a primary at B+1 seen on %0d pairs",
        name, example_seen);
    require(example_seen == pairs,
            "the partner identified at B-1 and the primary at B+1 not on every pair");
    require(monitor.excused >= pairs,
            "no primary identification without its partner after the commit");
  endtask
endclass

// Reset in mid-traffic in the oversampled mode, normal mode after it, then the mode again
class eb_test_os_reset extends eb_test_os_corner;
  function new(eb_env env);
    super.new(env, "os_reset");
    knobs.noise_sigma = 256;
    min_events = 4;
  endfunction

  virtual task body();
    longint flagged;
    longint timed;
    longint boundary;
    knobs.pulse_per_mille = 30;
    knobs.pulse_isolation = 8;
    run_crossings(30);
    accept();
    run_crossings(30);
    accept();
    require(monitor.frames_flagged > 0, "no oversampled frame before the reset");
    require(monitor.timed_words > 0, "no timed partner before the reset");

    // reset with pulses in flight, then normal mode
    env.reset_edges = 5;
    env.wait_cycles(8);
    mode_at_setup = 0;
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lanes();
    flagged = monitor.frames_flagged;
    timed   = monitor.timed_words;
    run_crossings(40);
    accept();
    run_crossings(20);
    require(monitor.frames_flagged == flagged, "oversampled frames after the reset");
    require(monitor.timed_words == timed, "timed partners after the reset");
    require(monitor.partner_own_ids > 0,
            "no partner identified on its own samples after the reset");
    require(monitor.mode_of(eb_model_seq(env.sb.model) - 1) == 0,
            "mode not normal after the reset");

    // the mode once more
    monitor.first_flagged_crossing = -1;
    mode_commit(1, boundary);
    run_crossings(50);
    accept();
    run_crossings(20);
    knobs.pulse_per_mille = 0;
    require(monitor.frames_flagged > flagged, "no oversampled frame after the mode was set again");
    require(
        monitor.first_flagged_crossing == 0, $sformatf(
        "first oversampled frame after the commit at crossing %0d", monitor.first_flagged_crossing
        ));
    require(monitor.timed_words > timed, "no timed partner after the mode was set again");
  endtask
endclass

// The mode bit of event headers, with the mode changing every orbit and a stalled stream that
// lets the windows of queued accepts be overwritten
class eb_test_os_ring_overwrite extends eb_test_os_corner;
  localparam int LATENCY = 40;
  int events_checked;
  int modes_seen[2];
  int data_lost;
  int overwritten_after_copy;
  bit toggling;

  function new(eb_env env);
    super.new(env, "os_ring_overwrite");
    min_events = 40;
  endfunction

  task toggle_modes();
    longint boundary;
    while (toggling) mode_commit(!monitor.mode_shadow, boundary);
  endtask

  function void check_events();
    while (env.events.events.size() != 0) begin
      eb_event_record        record = env.events.events.pop_front();
      bit             [63:0] first = record.beats[0];
      bit             [63:0] second = record.beats[1];
      bit             [ 7:0] flags = second[39:32];
      int                    number = int'(first[39:16]);
      bit                    empty = flags[5];
      longint                central;
      int                    expected;
      if (first[55:48] != 8'h04)
        env.sb.error($sformatf("format version of event %0d", number), "04", $sformatf(
                     "%02x", first[55:48]));
      if (number >= monitor.accept_seq.size()) begin
        env.sb.error($sformatf("event %0d", number), "an accept tracked by the testbench", "none");
        continue;
      end
      central  = monitor.accept_seq[number] - LATENCY;
      expected = empty ? 0 : monitor.mode_of(central);
      events_checked++;
      if (expected < 0) begin
        env.sb.error($sformatf("event %0d, central crossing seq %0d", number, central),
                     "a mode known to the testbench", "none");
        continue;
      end
      if (second[30] != 1'(expected))
        env.sb.error(
            $sformatf(
            "mode bit of event %0d (flags %02x, central crossing seq %0d)", number, flags, central),
            $sformatf("%0d", expected), $sformatf("%0d", second[30]));
      if (flags[1]) data_lost++;
      else if (!empty && record.beats.size() > 3) begin
        longint first_seq = monitor.seq_at_cycle(record.first_cycle);
        int overwriting = monitor.mode_of(central + 128);
        modes_seen[expected]++;
        if (first_seq > central + 128 && overwriting >= 0 && overwriting != expected)
          overwritten_after_copy++;
      end
    end
  endfunction

  virtual task body();
    env.events.keep_events = 1;
    env.write(REG_READOUT_CONFIG, 32'd5 | (32'd2 << 4) | (32'(LATENCY) << 8));
    knobs.pulse_per_mille = 20;
    toggling = 1;
    fork
      toggle_modes();
    join_none
    run_crossings(2 * knobs.orbit_length);

    // central crossings across a mode change
    at_model_crossing(knobs.orbit_length - 7);
    repeat (14) begin
      accept();
      run_crossings(1);
    end
    run_crossings(60);

    // accepts in consecutive crossings behind a held stream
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
    toggling = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(knobs.orbit_length);
    drain();
    check_events();
    $display(
        "%s: %0d events checked, records of normal and oversampled central crossings %0d %0d, %0d data lost, %0d left after their central row was written again in the other mode",
        name, events_checked, modes_seen[0], modes_seen[1], data_lost, overwritten_after_copy);
    require(modes_seen[0] > 0 && modes_seen[1] > 0, "events with records not seen in both modes");
    require(data_lost > 0, "no event lost its window while the stream was held");
    require(overwritten_after_copy > 0,
            "no event left after its central row was written again in the other mode");
  endtask
endclass

function automatic eb_test_base create_os_modes_test(string name, eb_env env);
  eb_test_os_late_errors    late_errors;
  eb_test_os_skew           skew;
  eb_test_os_set_change     set_change;
  eb_test_os_corr_one       corr_one;
  eb_test_os_mode_commit    mode_commit;
  eb_test_os_reset          reset;
  eb_test_os_ring_overwrite ring_overwrite;
  case (name)
    "os_late_errors": begin
      late_errors = new(env);
      return late_errors;
    end
    "os_skew": begin
      skew = new(env);
      return skew;
    end
    "os_set_change": begin
      set_change = new(env);
      return set_change;
    end
    "os_corr_one": begin
      corr_one = new(env);
      return corr_one;
    end
    "os_mode_commit": begin
      mode_commit = new(env);
      return mode_commit;
    end
    "os_reset": begin
      reset = new(env);
      return reset;
    end
    "os_ring_overwrite": begin
      ring_overwrite = new(env);
      return ring_overwrite;
    end
    default: return null;
  endcase
endfunction
