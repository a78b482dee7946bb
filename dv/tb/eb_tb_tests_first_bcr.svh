// Coefficient sets and masked samples across the first BCR after reset

// Every round resets the block, commits a set map, four sets per channel and playback at the
// first free-running orbit wrap, and then gives the first BCR in a chosen phase of a chosen
// crossing m. Every sample up to m + 2 is masked, so the first filter outputs that count are
// y[m+1] to y[m+3], whose windows still reach back across the BCR. The set map puts m to m + 3
// into different sets, so an output that took the set of a neighbour would move a peak bit.
class eb_test_sets_first_bcr extends eb_test_sets;
  localparam int PLAYBACK_LENGTH = 8;
  localparam int FIRST_ROW = -3;  // rows of the events, from the cut crossing
  localparam int LAST_ROW = 6;
  localparam int FRAMES_AFTER = 6;

  int rounds = 15;
  int playback_raw[16][PLAYBACK_LENGTH][15];
  int position_by_crossing[];

  // what the rounds reached
  int cuts;
  int cut_rounds;
  int rounds_done;
  string phases_cut;
  longint masked_words;  // sample words of crossings up to m+2 in events, masked as predicted
  longint unmasked_words;  // of crossings m+3 and later, unmasked as predicted
  longint wrong_masks;  // predicted the other way
  longint raw_differences;  // masked words whose raw code is not the played-back one
  longint straddling_events;  // events whose result word carries a peak bit of m+1 to m+4
  int rows_complete;  // rounds whose events carried every row from m-3 to m+6
  longint frames_after;  // valid frames of m+1 to m+6 that the frame monitor compared
  longint peaks_compared;
  longint peak_disagreements;  // peak bits of the model that this test works out otherwise
  longint set_disagreements;
  int sensitive_rounds;  // rounds where another set for y[m+1..m+3] moves a compared peak bit
  int sensitive_outputs[3];

  function new(eb_env env);
    super.new(env, "sets_first_bcr", 48);
    void'($value$plusargs("ROUNDS=%d", rounds));
    env.events.keep_events = 1;
    position_by_crossing   = new[knobs.orbit_length];
  endfunction

  virtual task body();
    int phases[$];
    for (int q = 0; q < 15; q++) phases.push_back(q);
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

  // Trains through crossing 0 whose first crossings are all filled, so the positions run on
  // across the BCR and the pedestal stays at its load value
  function void draw_pattern();
    int count = 0;
    random_trains(1);
    for (int x = 0; x <= 6; x++) empty[x] = 0;
    foreach (empty[x]) count += empty[x];
    if (count == 0) empty[knobs.orbit_length-4] = 1;
  endfunction

  // positions of the repeating orbit, counted from an empty crossing
  function void orbit_positions();
    int first = 0;
    int position = 0;
    while (!empty[first]) first++;
    for (int i = 0; i < knobs.orbit_length; i++) begin
      int x = (first + i) % knobs.orbit_length;
      position = empty[x] ? 0 : position + 1;
      position_by_crossing[x] = position;
    end
  endfunction

  // crossing to cut, deep enough in its train that m-1 is filled too
  function int pick_crossing();
    int candidates[$];
    foreach (position_by_crossing[x]) if (position_by_crossing[x] >= 2) candidates.push_back(x);
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // Sets 1, 2, 3, 0 for m to m+3, or 1, 1, 2, 3 for m to m+3 and 0 for m+4
  task limits_around(int position);
    int first = position + $urandom_range(0, 1);
    write_limits(first, first + 1, first + 2);
  endtask

  // Round of one reset and one first BCR in phase q
  task round(int q);
    int channels[$];
    longint boundary;
    longint cut;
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
    draw_pattern();
    write_pattern();
    orbit_positions();
    k = pick_crossing();
    require(k >= 0, "no crossing at position 2 or deeper");
    if (k < 0) return;
    limits_around(position_by_crossing[k]);
    load_playback();
    env.write(REG_PLAYBACK_CONFIG, 32'h1 | (32'(PLAYBACK_LENGTH - 1) << 8));

    // the commit waits for the first wrap of the free-running crossing number
    require(eb_model_synchronized(env.sb.model) == 0, "synchronized before the first BCR");
    commit_sets(boundary);
    limit_commits++;
    pattern_commits++;
    coef_commits++;
    run_crossings(2 * knobs.orbit_length);
    check_positions();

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
    for (longint c = cut + FIRST_ROW + 1; c <= cut + LAST_ROW; c++) aim(c);
    watch_frames(cut);
    check_cut(cut, k, q);
    check_sets(cut, k);
    count_outputs(cut, k, q);

    // every accept of the round leaves before the next reset, and no new one is aimed meanwhile
    run_crossings(latency + 10);
    target_changes = 0;
    drain();
    target_changes = 1;
    count_events(cut, k, q);
    rounds_done++;
  endtask

  // the model's positions of the orbit before the BCR against those of the pattern
  function void check_positions();
    longint now = eb_model_seq(env.sb.model);
    for (longint x = now - knobs.orbit_length; x < now; x++) begin
      int crossing = eb_model_crossing_of(env.sb.model, x);
      if (eb_model_position_of(env.sb.model, x) != position_by_crossing[crossing]) begin
        set_disagreements++;
        require(0, $sformatf(
                "position of crossing %0d: %0d in the model, %0d from the pattern",
                crossing,
                eb_model_position_of(
                    env.sb.model, x
                ),
                position_by_crossing[crossing]
                ));
      end
    end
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
    if (q < 14) cut_rounds++;
    if (length < 15) begin
      cuts++;
      phases_cut = {phases_cut, $sformatf(" %0d", q)};
    end
  endtask

  // The frames of m+1 to m+6 are valid. The frame monitor compares every word the model
  // defines, so each of them must be defined at its header cycle.
  task watch_frames(longint cut);
    bit [191:0] tower;
    bit [63:0] jet;
    int sof;
    longint first = eb_model_t0(env.sb.model, cut + 1);
    for (int j = 1; j <= FRAMES_AFTER; j++) begin
      longint header = first + 15 * (j - 1) + 105;
      while (env.cycle < header) env.wait_cycles(1);
      if (eb_model_lanes(
              env.sb.model, tower, jet, sof
          ) != 0 && sof != 0 && tower[3] == 0 && tower[15:4] == 12'(j - 1))
        frames_after++;
      else
        require(0, $sformatf("frame of crossing seq %0d (crossing %0d) not compared", cut + j, j - 1
                ));
    end
  endtask

  // Expected values of the interface, worked out here from the playback, the sets and the
  // pattern that the test wrote

  function int crossing_number(longint cut, int k, longint x);
    if (x > cut) return int'(x - cut - 1);
    return int'(((longint'(k) - (cut - x)) % knobs.orbit_length + knobs.orbit_length) %
                knobs.orbit_length);
  endfunction

  function int raw_of(int g, longint cut, int k, longint x);
    return playback_raw[g/15][crossing_number(cut, k, x)%PLAYBACK_LENGTH][g%15];
  endfunction

  // every sample up to m+2 is masked
  function int sample_value(int g, longint cut, int k, longint x);
    if (x <= cut + 2) return 0;
    return raw_of(g, cut, k, x) - env.fe.lanes[g/15].pedestal[g%15];
  endfunction

  function int set_by_rule(longint cut, int k, longint x);
    int position = x <= cut ? position_by_crossing[crossing_number(
        cut, k, x
    )] : position_by_crossing[k] + int'(x - cut);
    return set_of_position(position, limits);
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

  function bit peak(int y, int earlier, int later);
    return y > earlier && y >= later && y >= peak_threshold;
  endfunction

  // the model's sets of m-1 to m+4 against those of the positions, and m to m+3 all distinct
  function void check_sets(longint cut, int k);
    string sets = "";
    bit [3:0] used = '0;
    for (longint x = cut - 1; x <= cut + 4; x++) begin
      int model_set = eb_model_set_of(env.sb.model, x);
      sets = {sets, $sformatf(" %0d", model_set)};
      if (model_set != set_by_rule(cut, k, x)) set_disagreements++;
      if (x >= cut && x <= cut + 3 && model_set >= 0) used[model_set] = 1;
    end
    require(set_disagreements == 0, $sformatf(
            "sets of crossings seq %0d to %0d in the model:%s, from the positions otherwise",
            cut - 1,
            cut + 4,
            sets
            ));
    require($countones(used) >= 3, $sformatf(
            "sets of crossings seq %0d to %0d not distinct:%s", cut - 1, cut + 4, sets));
  endfunction

  // Peak bits of m+1 to m+4, the only part of the result words of those crossings that y[m+1]
  // to y[m+3] reach, worked out here and against the model. Then each of y[m+1] to y[m+3] takes
  // the set of a neighbouring crossing instead, and a round counts when that moves one of those
  // peak bits in any channel.
  function void count_outputs(longint cut, int k, int q);
    bit moved = 0;
    int changed[3] = '{0, 0, 0};
    for (int g = 0; g < 15 * knobs.num_slices; g++) begin
      int y[int];
      for (int j = 0; j <= 5; j++)
      y[j] = filter_output(g, set_by_rule(cut, k, cut + j), cut, k, cut + j);
      for (int j = 1; j <= 4; j++) begin
        int word = eb_model_result(env.sb.model, cut + j, g);
        peaks_compared++;
        if (word < 0 || word[11] != peak(y[j], y[j-1], y[j+1])) begin
          peak_disagreements++;
          if (peak_disagreements <= 5)
            $display(
                "sets_first_bcr: channel %0d crossing seq %0d result %04x, y %0d %0d %0d",
                g,
                cut + j,
                word,
                y[j-1],
                y[j],
                y[j+1]
            );
        end
      end
      for (int j = 1; j <= 3; j++) begin
        int own = set_by_rule(cut, k, cut + j);
        int other = set_by_rule(cut, k, cut + j - 1);
        int y_other[int] = y;
        if (other == own) other = set_by_rule(cut, k, cut + j + 1);
        if (other == own) other = (own + 1) % 4;
        y_other[j] = filter_output(g, other, cut, k, cut + j);
        for (int i = 1; i <= 4; i++)
        if (peak(y_other[i], y_other[i-1], y_other[i+1]) != peak(y[i], y[i-1], y[i+1])) begin
          changed[j-1]++;
          moved = 1;
          break;
        end
      end
    end
    if (moved) sensitive_rounds++;
    foreach (changed[j]) if (changed[j] > 0) sensitive_outputs[j]++;
    $display(
        "sets_first_bcr: BCR in phase %0d of crossing %0d (seq %0d), sets %0d %0d %0d %0d %0d of m-1 to m+3, channels whose peaks move with a neighbour's set for y[m+1] %0d, y[m+2] %0d, y[m+3] %0d",
        q, k, cut, eb_model_set_of(env.sb.model, cut - 1), eb_model_set_of(env.sb.model, cut),
        eb_model_set_of(env.sb.model, cut + 1), eb_model_set_of(env.sb.model, cut + 2),
        eb_model_set_of(env.sb.model, cut + 3), changed[0], changed[1], changed[2]);
  endfunction

  // Rows m-3 to m+6 in the events of the round, as the model predicts them: masked up to m+2,
  // with the played-back raw code kept, and unmasked from m+3. A channel with no sample in m
  // has no defined word there.
  function void count_events(longint cut, int k, int q);
    bit [LAST_ROW-FIRST_ROW:0] rows = '0;
    foreach (env.events.events[i]) begin
      eb_event_record e = env.events.events[i];
      bit [63:0] header;
      longint central;
      if (e.beats.size() < 3) continue;
      header = e.beats[1];
      if (header[37] || header[33] || header[49]) continue;
      central = -1;
      for (longint x = cut + FIRST_ROW - 8; x <= cut + LAST_ROW + 8; x++)
      if (header[27:16] == 12'(x)) central = x;
      if (central < 0) continue;
      if (central >= cut + 1 && central <= cut + 4) straddling_events++;
      for (longint x = central - pre; x < central - pre + window; x++) begin
        if (x - cut >= FIRST_ROW && x - cut <= LAST_ROW) rows[x-cut-FIRST_ROW] = 1;
        for (int g = 0; g < 15 * knobs.num_slices; g++) begin
          int word = eb_model_sample(env.sb.model, x, g);
          if (x == cut && g % 15 > q) continue;
          if (word < 0) wrong_masks++;
          else if (x <= cut + 2) begin
            if (word[14]) masked_words++;
            else wrong_masks++;
            if (word[13:0] != raw_of(g, cut, k, x)) raw_differences++;
          end else if (!word[14]) unmasked_words++;
          else wrong_masks++;
        end
      end
    end
    if (&rows) rows_complete++;
    env.events.events.delete();
  endfunction

  virtual function void requirements();
    $display(
        "sets_first_bcr: %0d rounds, %0d crossings cut short (phases%s), %0d sample words masked up to m+2 and %0d unmasked from m+3 in events, %0d the other way, %0d with another raw code, %0d of %0d rounds with every row m-3 to m+6, %0d events with a central crossing m+1 to m+4, %0d frames of m+1 to m+6 compared, %0d peak bits of m+1 to m+4 worked out (%0d differ from the model), %0d rounds where a neighbour's set moves a peak bit (y[m+1] %0d, y[m+2] %0d, y[m+3] %0d)",
        rounds_done, cuts, phases_cut, masked_words, unmasked_words, wrong_masks, raw_differences,
        rows_complete, rounds_done, straddling_events, frames_after, peaks_compared,
        peak_disagreements, sensitive_rounds, sensitive_outputs[0], sensitive_outputs[1],
        sensitive_outputs[2]);
    require(rounds_done == rounds, $sformatf("%0d of %0d rounds done", rounds_done, rounds));
    require(cuts == cut_rounds, $sformatf(
            "%0d of %0d BCRs before phase 14 cut a crossing short", cuts, cut_rounds));
    require(masked_words > 0 && unmasked_words > 0 && wrong_masks == 0, $sformatf(
            "sample words in events: %0d masked up to m+2, %0d unmasked from m+3, %0d otherwise",
            masked_words,
            unmasked_words,
            wrong_masks
            ));
    require(raw_differences == 0, $sformatf(
            "%0d masked sample words without their raw code", raw_differences));
    require(rows_complete == rounds, $sformatf(
            "%0d of %0d rounds with events for every row m-3 to m+6", rows_complete, rounds));
    require(straddling_events == 4 * rounds, $sformatf(
            "%0d events with a central crossing m+1 to m+4 in %0d rounds", straddling_events, rounds
            ));
    require(frames_after == FRAMES_AFTER * rounds, $sformatf(
            "%0d frames of m+1 to m+6 compared in %0d rounds", frames_after, rounds));
    require(peak_disagreements == 0 && set_disagreements == 0, $sformatf(
            "%0d peak bits and %0d sets or positions differ between the test and the model",
            peak_disagreements,
            set_disagreements
            ));
    require(2 * sensitive_rounds > rounds, $sformatf(
            "a neighbour's set for y[m+1] to y[m+3] moves a peak bit in only %0d of %0d rounds",
            sensitive_rounds,
            rounds
            ));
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
