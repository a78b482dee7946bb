// Oversampled mode: the review cases of the partner's veto, a filter commit, the first BCR and
// a saturated primary

// Filter output of a channel rebuilt from the model's sample words, with the given coefficients
function automatic bit os_rebuild_filter(eb_env env, longint x, int g, int coefficients[5],
                                         int drop, output int y);
  longint sum = 0;
  for (int k = 0; k < 5; k++) begin
    int word = eb_model_sample(env.sb.model, x + 2 - k, g);
    if (word < 0) return 0;
    if (!word[14])
      sum += longint'(coefficients[k]) * (int'(word[13:0]) - env.fe.lanes[g/15].pedestal[g%15]);
  end
  sum = sum >>> drop;
  y   = sum < 0 ? 0 : sum > 65535 ? 65535 : int'(sum);
  return 1;
endfunction

// t of the estimate, or -100 when D <= 0
function automatic int os_vertex(int a, int b, int c);
  int n = c - a;
  int d = 2 * b - a - c;
  int m;
  if (d <= 0) return -100;
  m = (8 * (n < 0 ? -n : n) + d) / (2 * d);
  if (m > 8) m = 8;
  return n < 0 ? -m : m;
endfunction

// R29: a veto train on the primaries right after the mode is set, while the partner's counter
// still runs from its own identification of B-1
class eb_test_os_veto_train extends eb_test_os_corner;
  localparam int PARTNER_THRESHOLD = 300;
  localparam int PRIMARY_LIFT = 20;
  localparam int WINDOW = 120;
  int own_before;
  int vetoed_candidates;
  int matched_ids;
  int early_ids;

  function new(eb_env env);
    super.new(env, "os_veto_train");
    veto = 2;
    mode_at_setup = 0;
    knobs.noise_sigma = 1024;
    min_events = 2;
  endfunction

  virtual task body();
    longint boundary;
    longint set;
    int heights[$] = '{200, 1200, 5000, 1200, 200, 0, 0};
    eb_axil_txn t;

    // Noise peaks are the primaries' candidates. We load their pedestal a little low so that
    // the filter output sits above the clip at 0, and keep the partners' own candidates to
    // the late pulse before the boundary.
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++) begin
        int g = 30 * p + c;
        void'(env.axil.post_write(channel_address(g, WORD_PEAK_THR), 32'd0));
        void'(env.axil.post_write(
            channel_address(g, WORD_PED_LOAD), 32'(env.fe.lanes[2*p].pedestal[c] - PRIMARY_LIFT)
        ));
        t = env.axil.post_write(channel_address(g + 15, WORD_PEAK_THR), 32'(PARTNER_THRESHOLD));
      end
    while (!t.done) env.wait_cycles(1);
    at_model_crossing(4);
    commit_next(boundary);

    // mode set at B, the partners identify B-1 on their own late samples
    mode_commit(1, set);
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++) late_samples(30 * p + 15 + c, set - 3, heights);
    fork
      accepts_for('{set, set + 2});
    join_none
    wait_model(set + WINDOW + 10);
    for (int p = 0; p < pairs; p++) for (int c = 0; c < 15; c++) check_channel(set, 30 * p + c);

    $display(
        "%s: mode set at crossing seq %0d, %0d partners identified B-1 on their own, %0d primary identifications with the partner after its counter ran out, %0d primary candidates under the primary's veto, %0d primary identifications while the partner's counter ran",
        name, set, own_before, matched_ids, vetoed_candidates, early_ids);
    require(own_before == 15 * pairs, "not every partner identified B-1 on its own samples");
    require(matched_ids >= 15 * pairs, "fewer primary identifications than channels");
    require(vetoed_candidates >= 4 * pairs,
            "fewer vetoed primary candidates than channels after the partners' counters ran out");
  endtask

  function void check_channel(longint set, int g);
    longint own = -1000;
    string  where;
    for (longint n = set - 1 - veto; n <= set - 1; n++) begin
      int w = word(n, g + 15);
      if (w >= 0 && w[10]) own = n;
    end
    if (own == set - 1) own_before++;
    for (longint n = set; n <= set + WINDOW; n++) begin
      int primary = word(n, g);
      int partner = word(n, g + 15);
      bit counter_ran_out = n > own + veto;
      where = $sformatf(
          "primary %0d at crossing seq %0d (mode set at %0d, partner's own identification at %0d)",
          g,
          n,
          set,
          own
      );
      if (primary < 0 || partner < 0) begin
        require(0, {"result words missing, ", where});
        return;
      end
      if (partner[10] && !primary[10])
        env.sb.error({"partner identification between the primary's, ", where}, "id' clear",
                     $sformatf("primary %04x, partner %04x", primary, partner));
      checked++;
      if (partner[14]) continue;
      if (primary[10]) begin
        if (!counter_ran_out) early_ids++;
        else if (!partner[10])
          env.sb.error({"partner of a primary identification, ", where}, "id' set", $sformatf(
                       "primary %04x, partner %04x", primary, partner));
        else matched_ids++;
      end else if (primary[11] && !primary[14] && counter_ran_out) vetoed_candidates++;
    end
  endfunction
endclass

// R30: a commit that doubles the coefficients of every pair channel, with pulses centred on
// B-3 to B. The estimate of B-2 takes a = y'[B-3] from the old coefficients.
class eb_test_os_filter_commit extends eb_test_os_corner;
  int old_coefficients[5];
  int new_coefficients[5];
  int compared;
  int timed;
  int mixed_timed;
  int mixed_moved;

  function new(eb_env env);
    super.new(env, "os_filter_commit");
    min_events = 2;
  endfunction

  function int y_of(longint n, int g, longint boundary, output bit known);
    int y;
    if (n >= boundary - 2) known = os_rebuild_filter(env, n, g, new_coefficients, env.fe.drop, y);
    else known = os_rebuild_filter(env, n, g, old_coefficients, env.fe.drop, y);
    return y;
  endfunction

  function bit masked_window(longint n, int g, int from, int to);
    for (longint i = n + from; i <= n + to; i++) begin
      int w = eb_model_sample(env.sb.model, i, g);
      if (w < 0 || w[14]) return 1;
    end
    return 0;
  endfunction

  function bit saturated_window(longint n, int g, int from, int to);
    for (longint i = n + from; i <= n + to; i++) begin
      int w = eb_model_sample(env.sb.model, i, g);
      if (w >= 0 && !w[14] && w[13:0] >= 14'h3FFF) return 1;
    end
    return 0;
  endfunction

  function void check(longint n, int g, longint boundary);
    int primary = word(n, g);
    int partner = word(n, g + 15);
    bit known_a;
    bit known_b;
    bit known_c;
    int a = y_of(n - 1, g + 15, boundary, known_a);
    int b = y_of(n, g, boundary, known_b);
    int c = y_of(n, g + 15, boundary, known_c);
    bit mid = masked_window(n, g + 15, -3, 3);
    bit id = primary >= 0 && primary[10] && !mid;
    bit clipped = a == 0 || a == 65535 || b == 0 || b == 65535 || c == 0 || c == 65535;
    int t = os_vertex(a, b, c);
    bit timed_expected = id && !saturated_window(
        n, g, -2, 2
    ) && !saturated_window(
        n, g + 15, -3, 2
    ) && !clipped && t != -100;
    int expected = (mid ? 'h4000 : 0) | (id ? 'h0400 : 0) |
        (timed_expected ? ('h20 | (t & 'h1F)) : 0);
    string where = $sformatf(
        "crossing seq %0d (commit at %0d), primary %0d, a b c %0d %0d %0d", n, boundary, g, a, b, c
    );
    if (!known_a || !known_b || !known_c || primary < 0) begin
      require(0, {"sample or result words missing, ", where});
      return;
    end
    expect_word({"time word across a coefficient commit, ", where}, partner, expected);
    compared++;
    if (timed_expected) timed++;
    if (n == boundary - 2 && timed_expected) begin
      int a_new;
      void'(os_rebuild_filter(env, n - 1, g + 15, new_coefficients, env.fe.drop, a_new));
      mixed_timed++;
      if (os_vertex(a_new, b, c) != t) mixed_moved++;
    end
  endfunction

  virtual task body();
    longint boundary;
    eb_axil_txn t;
    old_coefficients = env.fe.coefficients;
    foreach (new_coefficients[k]) new_coefficients[k] = 2 * old_coefficients[k];
    for (int g = 0; g < 30 * pairs; g++) begin
      void'(env.axil.post_write(
          channel_address(
              g, WORD_COEF01
          ),
          32'(new_coefficients[0] & 'h3FF) | (32'(new_coefficients[1] & 'h3FF) << 16)
      ));
      void'(env.axil.post_write(
          channel_address(
              g, WORD_COEF23
          ),
          32'(new_coefficients[2] & 'h3FF) | (32'(new_coefficients[3] & 'h3FF) << 16)
      ));
      t = env.axil.post_write(
          channel_address(
              g, WORD_COEF4
          ),
          32'(new_coefficients[4] & 'h3FF) | (32'(env.fe.drop) << 16)
      );
    end
    while (!t.done) env.wait_cycles(1);
    at_model_crossing(4);
    commit_next(boundary);

    // channel c peaks on B-3 + c mod 4, from 3 ns early to 3 ns late
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++)
        pulse(30 * p + c, boundary - 3 + c % 4, 1200 + 60 * c, 12 * ((c / 4) % 3 - 1));
    fork
      accepts_for('{boundary - 2, boundary});
    join_none
    wait_model(boundary + 6);
    for (int p = 0; p < pairs; p++)
      for (int c = 0; c < 15; c++)
        for (longint n = boundary - 5; n <= boundary + 3; n++) check(n, 30 * p + c, boundary);
    $display(
        "%s: %0d time words compared, %0d timed, %0d timed at B-2 with a from the old coefficients, %0d of them with another t than all-new coefficients would give",
        name, compared, timed, mixed_timed, mixed_moved);
    require(mixed_timed >= 2 * pairs, "fewer than two timed words per pair at B-2");
    require(mixed_moved > 0, "no estimate at B-2 moved by the old a");
  endtask
endclass

// R36: the mode committed before the first BCR, that BCR in phase 0 so the cut crossing lasts
// one cycle, a candidate in every crossing, and a masked late sample that ends mid' of channel
// 0's partner one crossing after the primary's first identification
class eb_test_os_first_bcr extends eb_test_os_corner;
  localparam int PLAYBACK_LENGTH = 8;
  localparam int MASKED_ROW = 2;  // crossing number of m+3
  localparam int CUT_CROSSING = 21;
  localparam int Primary[PLAYBACK_LENGTH] = '{20, 300, 1800, 3000, 1500, 500, 150, 40};
  localparam int Late[PLAYBACK_LENGTH] = '{120, 900, 2600, 2400, 900, 300, 80, 30};
  int one_cycle;
  int candidates;
  int cases;

  function new(eb_env env);
    super.new(env, "os_first_bcr");
    min_events = 1;
  endfunction

  task load_playback();
    eb_axil_txn t;
    for (int s = 0; s < knobs.num_slices; s++) begin
      void'(env.axil.post_write(lane_address(s, WORD_PLAYBACK_ADDR), 32'd0));
      for (int x = 0; x < PLAYBACK_LENGTH; x++)
      for (int c = 0; c < 15; c++) begin
        int raw = env.fe.lanes[s].pedestal[c] + (s % 2 == 0 ? Primary[(x+c)%PLAYBACK_LENGTH] :
              Late[(x+c)%PLAYBACK_LENGTH]);
        if (s % 2 == 1 && x == MASKED_ROW) raw |= 'h4000;
        t = env.axil.post_write(lane_address(s, WORD_PLAYBACK_DATA), 32'(raw));
      end
    end
    while (!t.done) env.wait_cycles(1);
  endtask

  virtual task run();
    longint boundary;
    longint commits;
    longint cut;
    monitor.veto = veto;
    monitor.start();

    // everything committed at the first wrap of the free-running crossing number
    env.reset(4);
    program_globals();
    env.write(REG_VETO, 32'(veto));
    env.write(REG_DECISION_TABLE, 32'hFFFF_FFFF);
    program_channels();
    load_playback();
    env.write(REG_PLAYBACK_CONFIG, 32'h1 | (32'(PLAYBACK_LENGTH - 1) << 8));
    require(eb_model_synchronized(env.sb.model) == 0, "synchronized before the first BCR");
    commits = env.sb.stat(STAT_COMMITS);
    commit();
    at_model_crossing(0);
    boundary = eb_model_seq(env.sb.model);
    require(env.sb.stat(STAT_COMMITS) == commits + 1, "no commit at the first wrap");
    run_crossings(2);

    // the BCR is sampled in phase 0 of crossing CUT_CROSSING
    do begin
      env.wait_cycles(1);
      check_stop();
    end while (!(eb_model_crossing(
        env.sb.model
    ) == CUT_CROSSING - 1 && eb_model_phase(
        env.sb.model
    ) == 14));
    cut = eb_model_seq(env.sb.model) + 1;
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(2);
    fork
      accepts_for('{cut + 6, cut + 7});
    join_none
    wait_model(cut + 20);
    check_cut(boundary, cut);
    finish_os();
  endtask

  function void check_cut(longint boundary, longint cut);
    longint length = eb_model_t0(env.sb.model, cut + 1) - eb_model_t0(env.sb.model, cut);
    longint n = cut + 6;
    require(monitor.mode_of(boundary) == 1 && monitor.mode_of(cut) == 1,
            "crossings from the first wrap on not in oversampled mode");
    require(length == 1 && eb_model_crossing_of(env.sb.model, cut + 1) == 0, $sformatf(
            "the BCR gave crossing seq %0d %0d cycles, then crossing %0d",
            cut,
            length,
            eb_model_crossing_of(
                env.sb.model, cut + 1
            )
            ));
    if (length == 1 && word(cut, 0) >= 0) one_cycle++;
    for (int p = 0; p < pairs; p++) begin
      int g = 30 * p;
      int primary;
      int next_primary;
      string where = $sformatf("primary %0d, first BCR in crossing seq %0d", g, cut);

      // every sample up to m+2 masked, so the first candidate is m+6
      for (longint x = cut - 2; x <= n + 1; x++) begin
        int w = word(x, g);
        if (w < 0) continue;
        expect_word($sformatf("mid of crossing seq %0d, %s", x, where), w,
                    x <= cut + 5 ? 'h4000 : 0, 'h4000);
      end
      expect_word({"primary at m+6, ", where}, word(n, g), 'h0400, 'h4400);
      expect_word({"primary at m+7, under its veto, ", where}, word(n + 1, g), 'h0000, 'h4400);
      expect_word({"partner at m+6, late sample of m+3 masked, ", where}, word(n, g + 15), 'h4000);
      expect_word({"partner at m+7, window clear, ", where}, word(n + 1, g + 15), 'h0000);
      primary = word(n, g);
      next_primary = word(n + 1, g);
      if (primary >= 0 && primary[10]) candidates++;
      if (word(
              n, g + 15
          ) == 'h4000 && word(
              n + 1, g + 15
          ) == 0 && next_primary >= 0 && !next_primary[14])
        cases++;
    end
    $display(
        "%s: first BCR cut crossing seq %0d to %0d cycles, primaries of channel 0 identified at m+6 in %0d pairs, mid' ending at m+6 in %0d",
        name, cut, length, candidates, cases);
    require(one_cycle == 1, "no one-cycle crossing with a word of channel 0");
    require(candidates == pairs, "channel 0 not identified at m+6 in every pair");
    require(cases == pairs, "mid' of channel 0's partner not set at m+6 and clear at m+7");
  endfunction
endclass

// The on-time samples saturate and no late sample does, so the primary's saturation alone
// leaves the crossing untimed
class eb_test_os_primary_saturated extends eb_test_os;
  int primary_only;
  int late_too;
  int other_reason;

  function new(eb_env env);
    super.new(env, "os_primary_saturated");
    crossings = 120;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    late_delay = 0;
    foreach (pair_drop_step[c]) pair_drop_step[c] = -1;
    need["untimed for a saturated pulse"] = 10;
  endfunction

  function bit sample_flags(longint x, int g, output bit masked, output bit saturated);
    int d;
    return estimate.sample(x, g, d, masked, saturated);
  endfunction

  function void count(longint n, int g);
    int primary = eb_model_result(env.sb.model, n, g);
    int partner = eb_model_result(env.sb.model, n, g + 15);
    bit masked;
    bit saturated;
    bit mid = 0;
    bit satpulse = 0;
    bit late_sat = 0;
    int a;
    int b;
    int c;
    if (primary < 0 || partner < 0 || !primary[10]) return;
    for (longint i = n - 3; i <= n + 3; i++) begin
      if (!sample_flags(i, g + 15, masked, saturated)) return;
      mid |= masked;
      if (i <= n + 2) late_sat |= saturated;
      if (!sample_flags(i, g, masked, saturated)) return;
      if (i >= n - 2 && i <= n + 2) satpulse |= saturated;
    end
    if (!satpulse) return;
    if (!estimate.filter(
            n - 1, g + 15, a
        ) || !estimate.filter(
            n, g, b
        ) || !estimate.filter(
            n, g + 15, c
        ))
      return;
    if (late_sat) late_too++;
    else if (mid || a == 0 || a == 65535 || b == 0 || b == 65535 || c == 0 || c == 65535 ||
             os_vertex(
            a, b, c
        ) == -100)
      other_reason++;
    else begin
      if (partner != 'h0400)
        env.sb.error($sformatf(
                     "time word of partner %0d at crossing seq %0d, primary saturated alone (a b c %0d %0d %0d)",
                     g + 15,
                     n,
                     a,
                     b,
                     c
                     ), "0400", $sformatf("%04x", partner));
      primary_only++;
    end
  endfunction

  // The peak falls within 3 ns of an on-time sample, where that sample reaches 0.99 of the
  // amplitude and the late samples at most 0.965, so amplitudes from 16500 to 16900 saturate
  // the on-time lane alone.
  virtual task body();
    knobs.accepts_on  = 1;
    knobs.accept_mean = 15;
    for (int round = 0; round < crossings / 12; round++) begin
      longint s0 = quiet_seq(4);
      for (int g = 0; g < 15 * knobs.num_slices; g++)
      if (primary(g)) pulse_at(g, s0, $urandom_range(0, 24) - 12, $urandom_range(16500, 16900));
      run_crossings(12);
      while (eb_model_seq(
          env.sb.model
      ) < s0 + 12) begin
        env.wait_cycles(15);
        check_stop();
      end
      for (int g = 0; g < 15 * knobs.num_slices; g++)
      if (primary(g)) for (longint n = s0 - 2; n <= s0 + 3; n++) count(n, g);
    end
    knobs.accepts_on = 0;
    $display(
        "%s: identified saturated primaries untimed for the saturation alone %0d, with a saturated late sample %0d, for another reason too %0d",
        name, primary_only, late_too, other_reason);
    if (primary_only < 10 && failure == "")
      failure = $sformatf(
          "%0d crossings untimed for the primary's saturation alone, at least 10 expected",
          primary_only
      );
  endtask
endclass

function automatic eb_test_base create_os_review_test(string name, eb_env env);
  eb_test_os_veto_train        veto_train;
  eb_test_os_filter_commit     filter_commit;
  eb_test_os_first_bcr         first_bcr;
  eb_test_os_primary_saturated primary_saturated;
  case (name)
    "os_veto_train": begin
      veto_train = new(env);
      return veto_train;
    end
    "os_filter_commit": begin
      filter_commit = new(env);
      return filter_commit;
    end
    "os_first_bcr": begin
      first_bcr = new(env);
      return first_bcr;
    end
    "os_primary_saturated": begin
      primary_saturated = new(env);
      return primary_saturated;
    end
    default: return null;
  endcase
endfunction
