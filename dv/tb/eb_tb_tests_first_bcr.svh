// Coefficient sets of the filter outputs whose samples straddle the first BCR after reset

// Every round resets the block, commits a set map, four sets per channel and playback at the
// first free-running orbit wrap, and then gives the first BCR in a chosen phase of a crossing
// whose neighbours use other sets. Playback is what makes the samples around that BCR count:
// the lanes cannot lock before it, so their words are all masked.
class eb_test_sets_first_bcr extends eb_test_sets;
  localparam int PLAYBACK_LENGTH = 8;

  int rounds = 14;
  int playback_raw[16][PLAYBACK_LENGTH][15];

  // what the rounds reached
  int cuts;
  int rounds_done;
  string phases_cut;
  longint outputs_moved;  // outputs whose set is not that of their own crossing
  longint outputs_changed;  // of these, outputs whose value differs between the two sets
  longint peaks_changed;  // peak[m+1] differs between the two, so the frame of m+1 depends on it
  longint events_straddling;  // events with records whose central crossing is m-1 or m
  longint frames_after;  // valid frames of crossing m+1 that the frame monitor compared

  function new(eb_env env);
    super.new(env, "sets_first_bcr", 48);
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.events.keep_events = 1;
  endfunction

  virtual task body();
    int phases[$];
    for (int q = 0; q < 14; q++) phases.push_back(q);
    phases.shuffle();
    $display("sets_first_bcr: %0d rounds", rounds);
    for (int i = 0; i < rounds; i++) round(phases[i%phases.size()]);
  endtask

  // Stimulus
  task load_playback();
    eb_axil_txn t;
    for (int s = 0; s < knobs.num_slices; s++) begin
      void'(env.axil.post_write(lane_address(s, WORD_PLAYBACK_ADDR), 32'd0));
      for (int x = 0; x < PLAYBACK_LENGTH; x++) begin
        for (int c = 0; c < 15; c++) begin
          int raw = env.fe.lanes[s].pedestal[c] + $urandom_range(20, 1200);
          playback_raw[s][x][c] = raw;
          t = env.axil.post_write(lane_address(s, WORD_PLAYBACK_DATA), 32'(raw));
        end
      end
    end
    while (!t.done) env.wait_cycles(1);
  endtask

  // limits that put single positions into sets of their own, so sets can change twice in a row
  task draw_limits();
    int l1 = $urandom_range(1, 4);
    int l2 = l1 + $urandom_range(1, 2);
    int l3 = l2 + $urandom_range(1, 2);
    write_limits(l1, l2, l3);
  endtask

  // Round of one reset and one first BCR in phase q
  task round(int q);
    int channels[$];
    longint boundary;
    longint cut;
    int set_by_crossing[];
    int k;
    int before_crossing;
    int before_phase;
    env.events.events.delete();
    env.reset(4);
    program_globals();
    env.write(REG_READOUT_CONFIG, readout_config());
    program_channels();
    all_channels(channels);
    program_sets(channels);
    random_trains(1);
    write_pattern();
    draw_limits();
    load_playback();
    env.write(REG_PLAYBACK_CONFIG, 32'h1 | (32'(PLAYBACK_LENGTH - 1) << 8));

    // the commit waits for the first wrap of the free-running crossing number
    require(eb_model_synchronized(env.sb.model) == 0, "synchronized before the first BCR");
    commit_sets(boundary);
    limit_commits++;
    pattern_commits++;
    coef_commits++;
    run_crossings(2 * knobs.orbit_length);

    // the crossing to cut: sets of the orbit just seen, two changes in a row where possible
    set_by_crossing = new[knobs.orbit_length];
    for (
        longint x = eb_model_seq(env.sb.model) - knobs.orbit_length;
        x < eb_model_seq(env.sb.model);
        x++
    )
      set_by_crossing[eb_model_crossing_of(env.sb.model, x)] = eb_model_set_of(env.sb.model, x);
    k = pick_crossing(set_by_crossing);
    require(k >= 0, "no change of set in the orbit before the first BCR");
    if (k < 0) return;

    // the BCR is sampled in the cycle after the one the model shows when it is requested
    before_crossing = q == 0 ? (k + knobs.orbit_length - 1) % knobs.orbit_length : k;
    before_phase = q == 0 ? 14 : q - 1;
    do begin
      env.wait_cycles(1);
      check_stop();
    end while (!(eb_model_crossing(
        env.sb.model
    ) == before_crossing && eb_model_phase(
        env.sb.model
    ) == before_phase));
    cut = eb_model_seq(env.sb.model) + (q == 0 ? 1 : 0);
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(2);
    for (longint c = cut - 3; c <= cut + 3; c++) aim(c);
    watch_first_frame(cut);
    check_cut(cut, k, q);
    count_outputs(cut, k, q);

    // every accept of the round leaves before the next reset, and no new one is aimed meanwhile
    run_crossings(latency + 10);
    target_changes = 0;
    drain();
    target_changes = 1;
    count_events(cut);
    rounds_done++;
  endtask

  function int pick_crossing(int set_by_crossing[]);
    int twice[$];
    int once[$];
    int n = knobs.orbit_length;
    for (int x = 0; x < n; x++) begin
      int s0 = set_by_crossing[x];
      int s1 = set_by_crossing[(x+n-1)%n];
      int s2 = set_by_crossing[(x+n-2)%n];
      if (s0 != s1 && s1 != s2) twice.push_back(x);
      else if (s0 != s1 || s1 != s2) once.push_back(x);
    end
    if (twice.size() > 0) return twice[$urandom_range(0, twice.size()-1)];
    if (once.size() > 0) return once[$urandom_range(0, once.size()-1)];
    return -1;
  endfunction

  // the BCR cut crossing k to q + 1 cycles and made the next one crossing 0
  task check_cut(longint cut, int k, int q);
    longint length;
    run_crossings(4);
    length = eb_model_t0(env.sb.model, cut + 1) - eb_model_t0(env.sb.model, cut);
    require(eb_model_crossing_of(env.sb.model, cut) == k && eb_model_crossing_of(
            env.sb.model, cut + 1) == 0 && length == q + 1, $sformatf(
            "BCR meant for phase %0d of crossing %0d gave crossing %0d of %0d cycles, then crossing %0d",
            q,
            k,
            eb_model_crossing_of(
                env.sb.model, cut
            ),
            length,
            eb_model_crossing_of(
                env.sb.model, cut + 1
            )
            ));
    if (length < 15) begin
      cuts++;
      phases_cut = {phases_cut, $sformatf(" %0d", q)};
    end
  endtask

  // The frame of the first crossing after the BCR is valid, and its peak test reads y[m]. It
  // leaves 105 cycles after its T0; the frame monitor compares every word the model defines.
  task watch_first_frame(longint cut);
    bit [191:0] tower;
    bit [63:0] jet;
    int sof;
    longint t0 = eb_model_t0(env.sb.model, cut + 1);
    while (env.cycle < t0 + 105) env.wait_cycles(1);
    if (eb_model_lanes(
            env.sb.model, tower, jet, sof
        ) != 0 && sof != 0 && tower[3] == 0 && tower[15:4] == 0)
      frames_after++;
    else
      require(0, $sformatf(
              "frame of crossing seq %0d (crossing 0 after the BCR) not compared", cut + 1));
  endtask

  // Expected values of the interface, worked out here for the count of what the round covers

  // start of crossing cut + j, in cycles from T0 of the cut crossing of q + 1 cycles
  function int start_of(int j, int q);
    return j <= 0 ? 15 * j : q + 1 + 15 * (j - 1);
  endfunction

  // offset from the cut crossing of the crossing in progress in the given cycle
  function int in_progress(int cycle, int q);
    for (int j = 4; j >= -8; j--) if (start_of(j, q) <= cycle) return j;
    return -9;
  endfunction

  // set of y[cut + j] of channel slot c: that of the crossing in progress 30 cycles before
  // d[cut + j + 2] of the channel was due
  function int rule_offset(int j, int c, int q);
    return in_progress(start_of(j + 2, q) + c - 30, q);
  endfunction

  function int crossing_number(longint cut, int k, longint x);
    if (x > cut) return int'(x - cut - 1);
    return int'(((longint'(k) - (cut - x)) % knobs.orbit_length + knobs.orbit_length) %
                knobs.orbit_length);
  endfunction

  function int sample_value(int g, longint cut, int k, longint x);
    int s = g / 15, c = g % 15;
    return playback_raw[s][crossing_number(
        cut, k, x
    )%PLAYBACK_LENGTH][c] - env.fe.lanes[s].pedestal[c];
  endfunction

  function int filter_output(int g, int set, longint cut, int k, longint n);
    longint sum = 0;
    for (int t = 0; t < 5; t++) begin
      int a = set == 0 ? env.fe.coefficients[t] : set_coef[g][set][t];
      sum += longint'(a) * sample_value(g, cut, k, n + 2 - t);
    end
    sum = sum >>> env.fe.drop;
    return sum < 0 ? 0 : sum > 65535 ? 65535 : int'(sum);
  endfunction

  function void count_outputs(longint cut, int k, int q);
    int moved = 0, changed = 0, peaks = 0;
    for (int x = -4; x <= 3; x++)
    require(eb_model_crossing_of(env.sb.model, cut + x) == crossing_number(cut, k, cut + x),
            $sformatf("crossing number of crossing seq %0d", cut + x));
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      int c = g % 15;
      int y_rule[int];
      int y_own[int];
      for (int j = -2; j <= 2; j++) begin
        int own = eb_model_set_of(env.sb.model, cut + j);
        int rule = eb_model_set_of(env.sb.model, cut + rule_offset(j, c, q));
        y_own[j]  = filter_output(g, own, cut, k, cut + j);
        y_rule[j] = filter_output(g, rule, cut, k, cut + j);
        if (rule == own) continue;
        moved++;
        if (y_rule[j] != y_own[j]) changed++;
      end
      if (peak(
              y_rule[1], y_rule[0], y_rule[2], peak_threshold
          ) != peak(
              y_own[1], y_own[0], y_own[2], peak_threshold
          ))
        peaks++;
    end
    outputs_moved += moved;
    outputs_changed += changed;
    peaks_changed += peaks;
    $display(
        "sets_first_bcr: BCR in phase %0d of crossing %0d (seq %0d), sets %0d %0d %0d %0d around it, %0d outputs take another set, %0d of them another value, %0d peaks of the next crossing change",
        q, k, cut, eb_model_set_of(env.sb.model, cut - 2), eb_model_set_of(env.sb.model, cut - 1),
        eb_model_set_of(env.sb.model, cut), eb_model_set_of(env.sb.model, cut + 1), moved, changed,
        peaks);
  endfunction

  function bit peak(int y, int earlier, int later, int threshold);
    return y > earlier && y >= later && y >= threshold;
  endfunction

  // events with records whose central crossing is m-1 or m: their result words carry y[m-1]
  // and y[m], and the model compared every beat of them
  function void count_events(longint cut);
    foreach (env.events.events[i]) begin
      eb_event_record e = env.events.events[i];
      bit [63:0] header;
      if (e.beats.size() < 3) continue;
      header = e.beats[1];
      if (header[37] || header[33]) continue;
      if (header[27:16] == 12'(cut - 1) || header[27:16] == 12'(cut)) events_straddling++;
    end
    env.events.events.delete();
  endfunction

  virtual function void requirements();
    $display(
        "sets_first_bcr: %0d rounds, %0d crossings cut short (phases%s), %0d outputs across the BCR with another set than their crossing, %0d with another value, %0d peaks changed, %0d events with a central crossing next to the BCR, %0d first frames compared",
        rounds_done, cuts, phases_cut, outputs_moved, outputs_changed, peaks_changed,
        events_straddling, frames_after);
    require(rounds_done == rounds, $sformatf("%0d of %0d rounds done", rounds_done, rounds));
    require(cuts == rounds, $sformatf("%0d of %0d BCRs cut a crossing short", cuts, rounds));
    require(outputs_changed > 0, "no output across the BCR whose set changes its value");
    require(events_straddling > 0, "no event with records for the crossings before the BCR");
    require(frames_after == rounds, $sformatf(
            "%0d first frames after the BCR compared in %0d rounds", frames_after, rounds));
    require(rounds < 4 || peaks_changed > 0, "no peak next to the BCR depends on the set");
  endfunction
endclass

function automatic eb_test_base create_first_bcr_test(string name, eb_env env);
  eb_test_sets_first_bcr sets_first_bcr;
  case (name)
    "sets_first_bcr": begin
      sets_first_bcr = new(env);
      return sets_first_bcr;
    end
    default: return null;
  endcase
endfunction
