// Coefficient sets by train position: set map, set blocks and their commits around trains

class eb_test_sets extends eb_test_base;
  int latency = 40;
  int window = 2;
  int pre = 1;
  int limits[3];
  bit empty[];  // empty bit by crossing number, as last written
  int set_coef[240][4][5];  // channel, set 1 to 3, tap
  int event_crossings;
  bit set_writes = 1;  // 0 leaves the set registers alone, to try the flow on a build without them
  string missing;

  // what the crossings and commits went through
  longint tallied = -1;
  longint set_crossings[4];
  longint deep_crossings;
  longint wrapped_trains;
  longint targets[$];  // central crossings to accept
  longint last_target = -1000;
  bit target_changes = 1;
  int limit_commits;
  int pattern_commits;
  int coef_commits;
  int commits_mid_train;
  int set_changes_at_commit;
  int empty_limits_seen;
  int equal_limits_seen;
  int unordered_limits_seen;

  function new(eb_env env, string name, int orbit_length);
    super.new(env, name);
    knobs.orbit_length = orbit_length;
    env.fe.orbit_length = orbit_length;
    empty = new[orbit_length];
    cal_slope = 32;
    min_events = 10;
    // crossings that one event of every channel takes on the stream at full TREADY
    event_crossings = ((15 * knobs.num_slices * (window + 1) + 3) / 4 + 3) / 15 + 1;
    void'($value$plusargs("SET_WRITES=%d", set_writes));
  endfunction

  virtual task run();
    start_watch();
    body();
    finish_sets();
  endtask

  // A test also fails when what it was written to exercise never happened
  function void require(bit condition, string what);
    if (condition || missing != "") return;
    missing = what;
    env.sb.note($sformatf("requirement of the test not met: %s", what));
  endfunction

  task finish_sets();
    target_changes = 0;
    targets.delete();
    knobs.accepts_on = 0;
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    drain();
    read_readout_status();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    for (int k = 1; k < 4; k++) begin
      require(set_crossings[k] > 0, $sformatf("no crossing used set %0d", k));
      require(env.sb.stat(STAT_SET_EVENTS + k - 1) > 0, $sformatf(
              "no event with records had a central crossing of set %0d", k));
    end
    $display(
        "sets %s: crossings by set %0d %0d %0d %0d, %0d at position 255, %0d trains through crossing 0, events by set %0d %0d %0d, commits of limits %0d pattern %0d coefficients %0d, %0d in a train, %0d changing the set at the boundary",
        name, set_crossings[0], set_crossings[1], set_crossings[2], set_crossings[3],
        deep_crossings, wrapped_trains, env.sb.stat(STAT_SET_EVENTS), env.sb.stat(
        STAT_SET_EVENTS + 1), env.sb.stat(STAT_SET_EVENTS + 2), limit_commits, pattern_commits,
        coef_commits, commits_mid_train, set_changes_at_commit);
    requirements();
    if (failure == "" && env.sb.mismatches() == 0 && missing != "") failure = missing;
    report();
  endtask

  virtual function void requirements();
  endfunction

  // Every edge: tally the crossings started, and accept the crossings aimed at
  task start_watch();
    fork
      forever begin
        @(env.sampled);
        watch();
      end
    join_none
  endtask

  function void watch();
    longint s = eb_model_seq(env.sb.model);
    if (s < 0) begin
      tallied = -1;
      last_target = -1000;
      targets.delete();
      return;
    end
    if (eb_model_phase(env.sb.model) == 0) tally(s);
    if (eb_model_phase(env.sb.model) == 5) begin
      while (targets.size() > 0 && targets[0] + longint'(latency) < s) void'(targets.pop_front());
      if (targets.size() > 0 && targets[0] + longint'(latency) == s) begin
        env.strobes.request(STROBE_L1A);
        void'(targets.pop_front());
      end
    end
  endfunction

  function void tally(longint s);
    if (tallied < s - 400) tallied = s - 400;
    for (longint x = tallied + 1; x <= s; x++) begin
      int set = eb_model_set_of(env.sb.model, x);
      int previous = eb_model_set_of(env.sb.model, x - 1);
      int position = eb_model_position_of(env.sb.model, x);
      if (set < 0) continue;
      set_crossings[set]++;
      if (position == 255) deep_crossings++;
      if (eb_model_crossing_of(env.sb.model, x) == 0 && position > 1) wrapped_trains++;
      // every other change of set, so the accepts spread over the kinds of change
      if (target_changes && previous >= 0 && previous != set &&
          x - 1 - last_target >= 3 * event_crossings && $urandom_range(
              0, 1
          ) == 0) begin
        aim(x - 1);
        aim(x);
        aim(x + 1);
      end
    end
    tallied = s;
  endfunction

  function void aim(longint central);
    int i = 0;
    while (i < targets.size() && targets[i] < central) i++;
    if (i < targets.size() && targets[i] == central) return;
    targets.insert(i, central);
    if (central > last_target) last_target = central;
  endfunction

  // Configuration
  function bit [31:0] readout_config();
    return 32'(window) | (32'(pre) << 4) | (32'(latency) << 8);
  endfunction

  function int clip10(int value);
    return value < -512 ? -512 : value > 511 ? 511 : value;
  endfunction

  function bit same_taps(int g, int k, int other);
    for (int t = 0; t < 5; t++) begin
      int tap = other == 0 ? env.fe.coefficients[t] : set_coef[g][other][t];
      if (set_coef[g][k][t] != tap) return 0;
    end
    return 1;
  endfunction

  // sets 1 to 3 of channel g: the front end's filter scaled and shifted per tap, all four distinct
  function void random_sets(int g);
    for (int k = 1; k < 4; k++) begin
      bit clash;
      for (int t = 0; t < 5; t++)
      set_coef[g][k][t] = clip10(
          env.fe.coefficients[t] * $urandom_range(30, 150) / 100 + $urandom_range(0, 40) - 20);
      do begin
        clash = 0;
        for (int other = 0; other < k; other++) if (same_taps(g, k, other)) clash = 1;
        if (clash)
          set_coef[g][k][2] = clip10(set_coef[g][k][2] + 7 * k - 100 * (set_coef[g][k][2] > 400));
      end while (clash);
    end
  endfunction

  function bit [31:0] set_word(int g, int k, int word);
    case (word)
      0: return 32'(set_coef[g][k][0] & 'h3FF) | (32'(set_coef[g][k][1] & 'h3FF) << 16);
      1: return 32'(set_coef[g][k][2] & 'h3FF) | (32'(set_coef[g][k][3] & 'h3FF) << 16);
      default: return 32'(set_coef[g][k][4] & 'h3FF);
    endcase
  endfunction

  function eb_axil_txn post_sets(int g);
    eb_axil_txn t;
    if (!set_writes) return null;
    for (int k = 1; k < 4; k++)
    for (int word = 0; word < 3; word++)
    t = env.axil.post_write(set_address(g, k, word), set_word(g, k, word));
    return t;
  endfunction

  // new sets for the given channels, written and waited for
  task program_sets(int channels[$]);
    eb_axil_txn t;
    foreach (channels[i]) begin
      random_sets(channels[i]);
      t = post_sets(channels[i]);
    end
    if (t != null) while (!t.done) env.wait_cycles(1);
  endtask

  function void all_channels(ref int channels[$]);
    channels.delete();
    for (int g = 0; g < 15 * knobs.num_slices; g++) channels.push_back(g);
  endfunction

  function void some_channels(ref int channels[$], input int count);
    channels.delete();
    for (int g = 0; g < 15 * knobs.num_slices; g++)
    if ($urandom_range(0, 15 * knobs.num_slices - 1) < count) channels.push_back(g);
    if (channels.size() == 0) channels.push_back($urandom_range(0, 15 * knobs.num_slices - 1));
  endfunction

  task write_limits(int l1, int l2, int l3);
    limits = '{l1, l2, l3};
    if (l1 == 0 && l2 == 0 && l3 == 0) empty_limits_seen++;
    else if (l1 == l2 && l2 == l3) equal_limits_seen++;
    else if ((l2 != 0 && l2 < l1) || (l3 != 0 && (l3 < l2 || l3 < l1))) unordered_limits_seen++;
    if (set_writes)
      env.write(REG_SET_LIMITS, 32'(l1 & 'hFF) | (32'(l2 & 'hFF) << 8) | (32'(l3 & 'hFF) << 16));
  endtask

  task random_limits();
    int a = $urandom_range(1, 40), b = $urandom_range(1, 40), c = $urandom_range(1, 255);
    case ($urandom_range(
        0, 5
    ))
      0: write_limits(0, 0, 0);
      1: write_limits(a, a, a);
      2: write_limits(a + 20, b, c);
      3: write_limits(a, a + b, a + b + $urandom_range(1, 60));
      4: write_limits($urandom_range(200, 255), $urandom_range(200, 255), 255);
      default: write_limits(0, b, c);
    endcase
  endtask

  task write_pattern();
    for (int w = 0; w < (knobs.orbit_length + 31) / 32; w++) begin
      bit [31:0] value = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < knobs.orbit_length) value[b] = empty[32*w+b];
      env.write(REG_BUNCH_PATTERN + 16'(4 * w), value);
    end
  endtask

  // Patterns. Trains of random length between gaps of one to four empty crossings.
  function void random_trains(bit through_zero);
    int x = 0;
    int count = 0;
    foreach (empty[i]) empty[i] = 0;
    while (x < knobs.orbit_length) begin
      int gap = $urandom_range(1, 4);
      for (int i = 0; i < gap && x < knobs.orbit_length; i++) empty[x++] = 1;
      x += $urandom_range(1, knobs.orbit_length / 2);
    end
    if (through_zero) begin
      empty[0] = 0;
      empty[1] = 0;
      empty[knobs.orbit_length-1] = 0;
      empty[knobs.orbit_length-2] = 0;
    end
    foreach (empty[i]) count += empty[i];
    if (count == 0) empty[knobs.orbit_length/2] = 1;
  endfunction

  function void filled();
    foreach (empty[i]) empty[i] = 0;
  endfunction

  // empty crossings first to first + count - 1, the rest filled
  function void one_gap(int first, int count);
    filled();
    for (int i = 0; i < count; i++) empty[(first+i)%knobs.orbit_length] = 1;
  endfunction

  // Commits. The commit request returns before its boundary, which this waits for, then aims
  // accepts at the crossings around it.
  task commit_sets(output longint boundary);
    longint commits = env.sb.stat(STAT_COMMITS);
    int previous;
    commit();
    do begin
      env.wait_cycles(1);
      check_stop();
    end while (!(eb_model_crossing(
        env.sb.model
    ) == 0 && eb_model_phase(
        env.sb.model
    ) == 0));
    boundary = eb_model_seq(env.sb.model);
    require(env.sb.stat(STAT_COMMITS) == commits + 1, $sformatf(
            "no commit at the boundary of crossing seq %0d", boundary));
    previous = eb_model_set_of(env.sb.model, boundary - 1);
    if (eb_model_position_of(
            env.sb.model, boundary
        ) > 0 && eb_model_position_of(
            env.sb.model, boundary - 1
        ) > 0)
      commits_mid_train++;
    if (previous != eb_model_set_of(env.sb.model, boundary)) set_changes_at_commit++;
    for (longint c = boundary - 3; c <= boundary + 2; c++) aim(c);
  endtask

  // Setup with the pattern, limits and sets in force from the first commit
  task setup_sets();
    int channels[$];
    env.reset(6);
    program_globals();
    env.write(REG_READOUT_CONFIG, readout_config());
    program_channels();
    all_channels(channels);
    program_sets(channels);
    write_pattern();
    write_limits(limits[0], limits[1], limits[2]);
    commit();
    synchronize();
    wait_lock();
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

  // the first crossing from now whose train position is at least p
  task wait_in_train(int p);
    do begin
      env.wait_cycles(1);
      check_stop();
    end while (eb_model_phase(
        env.sb.model
    ) != 3 || eb_model_position_of(
        env.sb.model, eb_model_seq(env.sb.model)
    ) < p);
  endtask

  // orbits of traffic, each followed by accepts of the latest crossings of sets 1 to 3
  task orbits(int n);
    repeat (n) begin
      run_crossings(knobs.orbit_length);
      aim_each_set();
    end
  endtask

  // a crossing up to 30 back can still be the central crossing of an accept
  function void aim_each_set();
    longint now = eb_model_seq(env.sb.model);
    for (int k = 1; k < 4; k++) begin
      for (longint x = now; x > now - 30 && x >= 0; x--) begin
        if (eb_model_set_of(env.sb.model, x) == k) begin
          aim(x);
          break;
        end
      end
    end
  endfunction

  // Register map of the sets: the shadow values, and the words that answer SLVERR
  task set_registers();
    bit [31:0] value;
    int g = $urandom_range(0, 15 * knobs.num_slices - 1);
    if (!set_writes) return;
    env.read(REG_SET_LIMITS, value);
    for (int k = 1; k < 4; k++)
      for (int word = 0; word < 3; word++) env.read(set_address(g, k, word), value);
    env.read(16'h8000 + 16'(16'h400 * (g / 15) + 16'h40 * (g % 15) + 4 * $urandom_range(0, 3)),
             value);
    env.read(set_address(g, $urandom_range(1, 3), 3), value);
    env.read(16'h8000 + 16'(16'h400 * (g / 15) + 16'h40 * 15 + 4 * $urandom_range(0, 15)), value);
    env.write(set_address(g, $urandom_range(1, 3), 3), 32'h0123_4567);
    env.write(16'h8000 + 16'(16'h400 * (g / 15) + 4 * $urandom_range(0, 3)), 32'h0000_0005);
    env.write(16'h8000 + 16'(16'h400 * (g / 15) + 16'h40 * 15 + 16'h14), 32'h0000_0005);
    if (knobs.num_slices < 16) begin
      env.read(16'h8000 + 16'(16'h400 * knobs.num_slices) + 16'h14, value);
      env.write(16'h8000 + 16'(16'h400 * knobs.num_slices) + 16'h14, 32'h0000_0005);
    end
    // partial strobes on a set word and on the limits
    env.write(set_address(g, 2, 1), 32'hFFFF_FFFF, 4'b0100);
    env.read(set_address(g, 2, 1), value);
    env.write(REG_SET_LIMITS, 32'hFFFF_FFFF, 4'b1000);
    env.read(REG_SET_LIMITS, value);
    // back to the values the test holds, so the next commit only changes what it means to
    for (int word = 0; word < 3; word++) env.write(set_address(g, 2, word), set_word(g, 2, word));
    write_limits(limits[0], limits[1], limits[2]);
  endtask

  // Learning on a few channels, with the status read where the model fixes it
  task learning(int channels[$], int k);
    bit [31:0] words[8];
    foreach (words[w]) words[w] = '0;
    foreach (channels[i]) words[channels[i]/32][channels[i]%32] = 1'b1;
    for (int w = 0; w < 8; w++) env.write(REG_LEARN_MASK + 16'(4 * w), words[w]);
    env.write(REG_LEARN_CONFIG, 32'h1 | (32'(k) << 8));
  endtask

  task read_learning();
    bit [31:0] value;
    env.wait_front_end(8, 0);
    env.read(REG_LEARN_STATUS, value);
    env.read(REG_INSTALL_COUNT, value);
    env.read(REG_DISCARD_COUNT, value);
    env.read(REG_STICKY, value);
  endtask
endclass

// Random trains, limits and sets, with commits of each and traffic in between
class eb_test_sets_random extends eb_test_sets;
  int steps = 10;

  function new(eb_env env);
    super.new(env, "sets_random", $urandom_range(40, 96));
    void'($value$plusargs("STEPS=%d", steps));
  endfunction

  task pattern_commit(bit long_train);
    longint boundary;
    if (long_train) filled();
    else random_trains($urandom_range(0, 2) != 0);
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
  endtask

  virtual task body();
    int channels[$];
    longint boundary;
    random_trains(1);
    limits = '{$urandom_range(1, 10), $urandom_range(5, 30), $urandom_range(20, 255)};
    setup_sets();
    knobs.pulse_per_mille = 40;
    knobs.pulse_saturated_per_mille = 20;
    knobs.accept_min = 3;
    knobs.accept_mean = 4 * event_crossings;
    knobs.accepts_on = 1;
    $display("sets_random: orbit %0d crossings, limits %0d %0d %0d, %0d steps", knobs.orbit_length,
             limits[0], limits[1], limits[2], steps);
    orbits(3);
    for (int step = 0; step < steps; step++) begin
      int action = step == 1 ? 4 : step == 3 ? 3 : $urandom_range(0, 5);
      case (action)
        0: begin
          random_limits();
          commit_sets(boundary);
          limit_commits++;
        end
        1: pattern_commit(0);
        2: begin
          some_channels(channels, 8);
          program_sets(channels);
          commit_sets(boundary);
          coef_commits++;
        end
        3: begin
          random_limits();
          some_channels(channels, 8);
          program_sets(channels);
          random_trains(1);
          write_pattern();
          commit_sets(boundary);
          limit_commits++;
          coef_commits++;
          pattern_commits++;
        end
        4: begin
          // deeper than 255: a limit at 255 and one below it, over a pattern without gaps
          write_limits($urandom_range(1, 100), $urandom_range(150, 254), 255);
          limit_commits++;
          pattern_commit(1);
          orbits(300 / knobs.orbit_length + 2);
          pattern_commit(0);
        end
        default: set_registers();
      endcase
      orbits($urandom_range(2, 5));
    end
  endtask

  virtual function void requirements();
    require(deep_crossings > 0, "no crossing at position 255");
    require(wrapped_trains > 0, "no train through crossing 0");
    require(limit_commits > 0 && pattern_commits > 0 && coef_commits > 0,
            "a kind of commit (limits, pattern, coefficients) never happened");
    require(commits_mid_train > 0, "no commit inside a train");
  endfunction
endclass

// A limits commit inside a train that runs through crossing 0, alone and with new coefficients
class eb_test_sets_limits_commit extends eb_test_sets;
  function new(eb_env env);
    super.new(env, "sets_limits_commit", 48);
  endfunction

  virtual task body();
    int channels[$];
    longint boundary;
    // one train from crossing 36 through crossing 0 to crossing 29, so crossing 0 is position 13
    one_gap(30, 6);
    limits = '{4, 10, 20};
    setup_sets();
    knobs.pulse_per_mille = 60;
    orbits(3);

    // crossing 0 moves from set 3 to set 1, every set of every channel changes as well
    write_limits(15, 3, 30);
    all_channels(channels);
    program_sets(channels);
    commit_sets(boundary);
    limit_commits++;
    coef_commits++;
    orbits(3);

    // limits alone: the train falls back to set 0 from crossing 0 on
    write_limits(0, 0, 0);
    commit_sets(boundary);
    limit_commits++;
    orbits(3);

    // equal limits, with new sets of a few channels
    write_limits(13, 13, 13);
    some_channels(channels, 6);
    program_sets(channels);
    commit_sets(boundary);
    limit_commits++;
    coef_commits++;
    orbits(3);

    // the same limits again with new coefficients: no change of the map
    write_limits(13, 13, 13);
    some_channels(channels, 6);
    program_sets(channels);
    commit_sets(boundary);
    coef_commits++;
    orbits(2);

    // out of order: crossing 0 moves from set 1 to set 3
    write_limits(11, 2, 40);
    commit_sets(boundary);
    limit_commits++;
    orbits(3);
    set_registers();
    orbits(2);
  endtask

  virtual function void requirements();
    require(commits_mid_train >= 5, $sformatf("%0d commits inside a train", commits_mid_train));
    require(set_changes_at_commit >= 3, $sformatf(
            "%0d commits changed the set at their boundary", set_changes_at_commit));
    require(wrapped_trains > 0, "no train through crossing 0");
    require(empty_limits_seen > 0 && equal_limits_seen > 0 && unordered_limits_seen > 0,
            "limits zero, equal and out of order not all written");
  endfunction
endclass

// Pattern commits over a train through crossing 0, with limits nonzero and with limits zero, and
// learning running so the restarts show in the counters
class eb_test_sets_pattern_commit extends eb_test_sets;
  function new(eb_env env);
    super.new(env, "sets_pattern_commit", 48);
  endfunction

  virtual task body();
    longint boundary;
    int learners[$] = '{0, 5, 17};
    one_gap(20, 6);
    limits = '{5, 12, 40};
    setup_sets();
    knobs.pulse_per_mille = 60;
    learning(learners, 0);
    orbits(3);
    read_learning();

    // new gaps while crossing 0 sits inside the train: positions go on from the old pattern
    one_gap(40, 5);
    for (int x = 10; x < 13; x++) empty[x] = 1;
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    read_learning();
    orbits(3);
    read_learning();

    // the same pattern written again still counts as a pattern commit
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    read_learning();
    orbits(3);

    // a long train through crossing 0 with a single gap
    one_gap(24, 1);
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    orbits(7);
    read_learning();

    // limits to zero, then a pattern commit that leaves them at zero
    write_limits(0, 0, 0);
    commit_sets(boundary);
    limit_commits++;
    orbits(2);
    read_learning();
    random_trains(1);
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    read_learning();
    orbits(2);
    read_learning();

    // limits back on together with a pattern
    random_trains(1);
    write_pattern();
    write_limits(3, 6, 9);
    commit_sets(boundary);
    pattern_commits++;
    limit_commits++;
    orbits(3);
    read_learning();
  endtask

  virtual function void requirements();
    require(commits_mid_train >= 4, $sformatf("%0d commits inside a train", commits_mid_train));
    require(wrapped_trains > 0, "no train through crossing 0");
  endfunction
endclass

// Resets inside a train. After reset every crossing reads as filled, so the positions climb from 1
// until a pattern commits, and the limits make the sets change deep in that climb.
class eb_test_sets_reset_train extends eb_test_sets;
  longint set_events_before;

  function new(eb_env env);
    super.new(env, "sets_reset_train", 40);
  endfunction

  // Only the set blocks and set-0 words of a few channels, so the commit comes early. Every
  // other register keeps its reset value.
  task reprogram(int reset_edges);
    int channels[$];
    eb_axil_txn t;
    wait_in_train(4);
    env.reset(reset_edges);
    program_globals();
    env.write(REG_READOUT_CONFIG, readout_config());
    some_channels(channels, 6);
    foreach (channels[i]) begin
      random_sets(channels[i]);
      void'(env.axil.post_write(channel_address(channels[i], WORD_COEF01), coef01()));
      void'(env.axil.post_write(channel_address(channels[i], WORD_COEF23), coef23()));
      void'(env.axil.post_write(channel_address(channels[i], WORD_COEF4), coef4()));
      t = post_sets(channels[i]);
    end
    while (t != null && !t.done) env.wait_cycles(1);
    write_limits(150, 200, 250);
    // the commit must land at the BCR, which it can only once the clear of the pattern is over
    while (eb_model_pattern_free(env.sb.model) + 8 > env.cycle) env.wait_cycles(1);
    commit();
    synchronize();
    wait_lock();
    check_stop();
  endtask

  virtual task body();
    longint boundary;
    random_trains(1);
    limits = '{3, 8, 14};
    setup_sets();
    knobs.pulse_per_mille = 40;
    orbits(3);

    set_events_before = env.sb.stat(STAT_SET_EVENTS) + env.sb.stat(STAT_SET_EVENTS + 1) +
        env.sb.stat(STAT_SET_EVENTS + 2);
    reprogram(4);
    orbits(300 / knobs.orbit_length);
    check_climb();
    random_trains(1);
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    orbits(3);

    // a reset of one cycle
    reprogram(1);
    orbits(300 / knobs.orbit_length);
    check_climb();
  endtask

  // With no pattern committed since reset every crossing is filled, so crossing seq n has
  // position n + 1 up to 255. This checks the model against that rule.
  function void check_climb();
    longint now = eb_model_seq(env.sb.model);
    for (longint x = now > 400 ? now - 400 : 0; x <= now; x++) begin
      int position = eb_model_position_of(env.sb.model, x);
      int want = x >= 254 ? 255 : int'(x) + 1;
      if (position >= 0 && position != want) begin
        env.sb.error($sformatf("train position of crossing seq %0d after reset", x), $sformatf(
                     "%0d", want), $sformatf("%0d in the model", position));
        return;
      end
    end
  endfunction

  virtual function void requirements();
    require(deep_crossings > 0, "no crossing at position 255");
    require(env.sb.stat(STAT_SET_EVENTS) + env.sb.stat(STAT_SET_EVENTS + 1) + env.sb.stat(
            STAT_SET_EVENTS + 2) > set_events_before, "no event of sets 1 to 3 after a reset");
  endfunction
endclass

// Realignment BCRs inside a train, into a filled and into an empty crossing 0, with learning
// running so the restart shows in the counters
class eb_test_sets_realign_train extends eb_test_sets;
  function new(eb_env env);
    super.new(env, "sets_realign_train", 48);
  endfunction

  virtual task body();
    int learners[$] = '{1, 2, 40};
    bit [31:0] value;
    longint boundary;
    one_gap(30, 4);
    limits = '{6, 14, 30};
    setup_sets();
    knobs.pulse_per_mille = 60;
    learning(learners, 0);
    orbits(3);
    read_learning();

    // crossing 20 sits at position 35 of the train that started at crossing 34
    realign_at(20, 1);
    read_learning();
    orbits(3);
    read_learning();

    // now the gap covers crossing 0: realign from inside the train into it
    one_gap(46, 4);
    write_pattern();
    commit_sets(boundary);
    pattern_commits++;
    orbits(3);
    realign_at(25, 0);
    read_learning();
    orbits(4);
    read_learning();
    env.read(REG_STICKY, value);
  endtask

  // realignment from a crossing inside a train, into a filled or an empty crossing 0
  task realign_at(int x, bit filled_zero);
    longint boundary;
    realign(x);
    boundary = eb_model_seq(env.sb.model);
    require(eb_model_crossing(env.sb.model) == 0 && eb_model_phase(env.sb.model) == 0,
            "the realignment did not start crossing 0 where expected");
    require(eb_model_position_of(env.sb.model, boundary - 1) > 0, $sformatf(
            "realignment at crossing %0d outside a train", x));
    require((eb_model_position_of(env.sb.model, boundary) > 0) == filled_zero, $sformatf(
            "crossing 0 after the realignment at crossing %0d is %s",
            x,
            filled_zero ? "empty" : "filled"
            ));
    for (longint c = boundary - 3; c <= boundary + 2; c++) aim(c);
  endtask

  virtual function void requirements();
    require(wrapped_trains > 0, "no train through crossing 0");
  endfunction
endclass

function automatic eb_test_base create_sets_test(string name, eb_env env);
  eb_test_sets_random         sets_random;
  eb_test_sets_limits_commit  sets_limits_commit;
  eb_test_sets_pattern_commit sets_pattern_commit;
  eb_test_sets_reset_train    sets_reset_train;
  eb_test_sets_realign_train  sets_realign_train;
  case (name)
    "sets_random": begin
      sets_random = new(env);
      return sets_random;
    end
    "sets_limits_commit": begin
      sets_limits_commit = new(env);
      return sets_limits_commit;
    end
    "sets_pattern_commit": begin
      sets_pattern_commit = new(env);
      return sets_pattern_commit;
    end
    "sets_reset_train": begin
      sets_reset_train = new(env);
      return sets_reset_train;
    end
    "sets_realign_train": begin
      sets_realign_train = new(env);
      return sets_realign_train;
    end
    default: return null;
  endcase
endfunction
