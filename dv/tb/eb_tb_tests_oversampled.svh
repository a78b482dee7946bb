// Oversampled input mode on lane pairs: time words against an estimate worked out from samples

// INPUT_MODE must read back 1 with OKAY once committed, or nothing that follows measures the mode
task automatic require_mode(eb_test_base test);
  eb_axil_txn t = test.env.axil.post_read(16'h008C);
  while (!t.done) @(test.env.sampled);
  if (t.response != 0 || t.rdata[0] != 1)
    test.fail($sformatf(
              "INPUT_MODE reads %0d with response %0d after its commit, so the block is not in oversampled mode",
              t.rdata[0],
              t.response
              ));
endtask

// Every partner time word of the model, checked against the parabola through filter outputs
// that we compute here from the model's sample words, and tallied by the reason it is untimed
class eb_os_checker;
  eb_env env;
  int pairs;
  int sat_code = 16383;
  int coefficients[5];
  int drop[240];
  int pedestal[240];
  longint first_seq = -1;
  bit running;
  int print_limit = 10;

  longint words;
  longint unknown;
  longint identified;
  longint timed;
  longint errors;
  longint untimed_satpulse;  // the primary's pulse is saturated
  longint untimed_late_sat;  // only a late sample is saturated
  longint untimed_clip;  // only a clipped a, b or c
  longint untimed_clip_low;
  longint untimed_clip_high;
  longint untimed_clip_at[3];  // a, b, c
  longint untimed_d;  // only D <= 0
  longint untimed_mid;  // the primary is identified, the partner masked
  longint t_count[17];  // t from -8 to 8

  function new(eb_env env);
    this.env = env;
    pairs = env.knobs.num_slices / 2;
  endfunction

  task start(longint first);
    first_seq = first;
    if (running) return;
    running = 1;
    fork
      forever begin
        @(env.sampled);
        watch();
      end
    join_none
  endtask

  function void stop();
    first_seq = -1;
  endfunction

  function void watch();
    longint s = eb_model_seq(env.sb.model);
    if (first_seq < 0 || s < 0 || eb_model_phase(env.sb.model) != 0) return;
    if (s - 12 < first_seq) return;
    for (int p = 0; p < pairs; p++) for (int c = 0; c < 15; c++) check_pair(s - 12, 30 * p + c);
  endfunction

  // sample of crossing x: d, mask and saturation, or 0 when the model has none
  function bit sample (longint x, int g, output int d, output bit masked, output bit saturated);
    int word = eb_model_sample(env.sb.model, x, g);
    d = 0;
    masked = 0;
    saturated = 0;
    if (word < 0) return 0;
    masked = word[14];
    saturated = !masked && word[13:0] >= sat_code;
    if (!masked) d = int'(word[13:0]) - pedestal[g];
    return 1;
  endfunction

  function bit filter(longint x, int g, output int y);
    int sum = 0;
    int d;
    bit masked;
    bit saturated;
    for (int k = 0; k < 5; k++) begin
      if (!sample (x + 2 - k, g, d, masked, saturated)) return 0;
      sum += coefficients[k] * d;
    end
    y = sum >>> drop[g];
    if (y < 0) y = 0;
    if (y > 65535) y = 65535;
    return 1;
  endfunction

  function void mismatch(string what, longint x, int g, string expected, int word, string values);
    errors++;
    if (errors <= print_limit)
      $display(
          "os_checker: %s of partner %0d crossing seq %0d: expected %s, model word %04x (%s)",
          what,
          g + 15,
          x,
          expected,
          word[15:0],
          values
      );
  endfunction

  function void check_pair(longint x, int g);
    int    partner = g + 15;
    int    primary_word = eb_model_result(env.sb.model, x, g);
    int    word = eb_model_result(env.sb.model, x, partner);
    int    a;
    int    b;
    int    c;
    int    n;
    int    d;
    int    m;
    int    t;
    int    value;
    bit    masked;
    bit    saturated;
    bit    mid = 0;
    bit    satpulse = 0;
    bit    late_sat = 0;
    bit    clipped;
    bit    timed_expected;
    bit    id_expected;
    string values;
    if (primary_word < 0 || word < 0 || !filter(
            x - 1, partner, a
        ) || !filter(
            x, g, b
        ) || !filter(
            x, partner, c
        )) begin
      unknown++;
      return;
    end
    words++;

    // masks and saturation
    for (longint i = x - 3; i <= x + 3; i++) begin
      if (!sample (i, partner, value, masked, saturated)) begin
        unknown++;
        return;
      end
      mid |= masked;
      if (i <= x + 2) late_sat |= saturated;
      void'(sample (i, g, value, masked, saturated));
      if (i >= x - 2 && i <= x + 2) satpulse |= saturated;
    end

    // estimate
    n = c - a;
    d = 2 * b - a - c;
    clipped = a == 0 || a == 65535 || b == 0 || b == 65535 || c == 0 || c == 65535;
    values = $sformatf("a %0d b %0d c %0d N %0d D %0d, primary word %04x", a, b, c, n, d,
                       primary_word[15:0]);
    id_expected = primary_word[10] && !mid;
    timed_expected = id_expected && !satpulse && !late_sat && !clipped && d > 0;
    t = 0;
    if (timed_expected) begin
      m = (8 * (n < 0 ? -n : n) + d) / (2 * d);
      if (m > 8) m = 8;
      t = n < 0 ? -m : m;
    end

    // fields
    if (word[14] != mid) mismatch("mid'", x, g, $sformatf("%0d", mid), word, values);
    if (primary_word[13] != satpulse)
      mismatch("primary satpulse", x, g, $sformatf("%0d", satpulse), word, values);
    if (word[15] || word[13:11] != 0 || word[9:6] != 0)
      mismatch("zero bits", x, g, "zero in 15, 13:11 and 9:6", word, values);
    if (word[10] != id_expected) mismatch("id'", x, g, $sformatf("%0d", id_expected), word, values);
    if (word[5] != timed_expected)
      mismatch("timed", x, g, $sformatf("%0d", timed_expected), word, values);
    else if (signed'(word[4:0]) != t) mismatch("t", x, g, $sformatf("%0d", t), word, values);

    // tallies
    if (word[10]) identified++;
    if (primary_word[10] && mid) untimed_mid++;
    if (!word[10] || word[5]) begin
      if (word[5]) begin
        timed++;
        t_count[int'(signed'(word[4:0]))+8]++;
      end
      return;
    end
    if (satpulse) untimed_satpulse++;
    else if (late_sat && !clipped && d > 0) untimed_late_sat++;
    else if (clipped && !late_sat && d > 0) begin
      untimed_clip++;
      if (a == 0 || b == 0 || c == 0) untimed_clip_low++;
      if (a == 65535 || b == 65535 || c == 65535) untimed_clip_high++;
      if (a == 0 || a == 65535) untimed_clip_at[0]++;
      if (b == 0 || b == 65535) untimed_clip_at[1]++;
      if (c == 0 || c == 65535) untimed_clip_at[2]++;
    end else if (d <= 0 && !clipped && !late_sat) untimed_d++;
  endfunction

  function string summary();
    return $sformatf(
        "%0d time words checked (%0d unknown), %0d identified, %0d timed, untimed for: saturated pulse %0d, late sample saturated %0d, clipped %0d (at 0 %0d, at 65535 %0d, in a b c %0d %0d %0d), D <= 0 %0d, partner masked %0d, %0d disagreements",
        words,
        unknown,
        identified,
        timed,
        untimed_satpulse,
        untimed_late_sat,
        untimed_clip,
        untimed_clip_low,
        untimed_clip_high,
        untimed_clip_at[0],
        untimed_clip_at[1],
        untimed_clip_at[2],
        untimed_d,
        untimed_mid,
        errors
    );
  endfunction
endclass

// Set-up of the mode: skews of a pair within the window, coarse delays for a late lane held back
// by a crossing, INPUT_MODE committed with the channel settings
class eb_test_os extends eb_test_base;
  localparam bit [15:0] REG_INPUT_MODE = 16'h008C;

  eb_os_checker estimate;
  int late_delay;
  int partner_drop_step[15];  // partner drop below the primary's, by channel
  int pair_drop_step[15];  // drop of both below the common drop
  int partner_pedestal_step[15];  // partner pedestal loaded above its baseline
  longint need[string];  // least tally of each case

  function new(eb_env env, string name);
    super.new(env, name);
    estimate   = new(env);
    min_events = 2;
  endfunction

  // A front end that sends every word at once puts the late lane 7 or 8 cycles behind the
  // on-time lane. Held back by a crossing, it sits 7 or 8 cycles ahead.
  function void pair_skews();
    string text = "";
    for (int s = 0; s + 1 < knobs.num_slices; s += 2) begin
      int on_time = late_delay ? $urandom_range(7, 14) : $urandom_range(0, 6);
      int late = on_time + 7 + $urandom_range(0, 1) - 15 * late_delay;
      if (late < 0) late = 0;
      env.fe.lanes[s].skew   = on_time;
      env.fe.lanes[s+1].skew = late;
      env.cov.sample_lane(on_time);
      env.cov.sample_lane(late);
      text = {text, $sformatf(" %0d %0d", on_time, late)};
    end
    $display("%s: late lane held back by %0d crossings, lane skews%s", name, late_delay, text);
  endfunction

  function bit [31:0] coef4_drop(int drop);
    return 32'(env.fe.coefficients[4] & 'h3FF) | (32'(drop) << 16);
  endfunction

  task program_pairs();
    eb_axil_txn t;
    estimate.coefficients = env.fe.coefficients;
    for (int p = 0; p < knobs.num_slices / 2; p++) begin
      for (int c = 0; c < 15; c++) begin
        int g = 30 * p + c;
        int primary_drop = env.fe.drop - pair_drop_step[c];
        int partner_drop = primary_drop - partner_drop_step[c];
        int baseline = env.fe.lanes[2*p+1].pedestal[c];
        estimate.drop[g] = primary_drop;
        estimate.drop[g+15] = partner_drop;
        estimate.pedestal[g] = env.fe.lanes[2*p].pedestal[c];
        estimate.pedestal[g+15] = baseline + partner_pedestal_step[c];
        if (primary_drop != env.fe.drop)
          void'(env.axil.post_write(channel_address(g, WORD_COEF4), coef4_drop(primary_drop)));
        if (partner_drop != env.fe.drop)
          void'(env.axil.post_write(channel_address(g + 15, WORD_COEF4), coef4_drop(partner_drop)));
        if (partner_pedestal_step[c] != 0)
          void'(env.axil.post_write(
              channel_address(g + 15, WORD_PED_LOAD), 32'(estimate.pedestal[g+15])
          ));
        if (late_delay != 0) begin
          void'(env.axil.post_write(channel_address(g, WORD_ALIGN), 32'(late_delay)));
          void'(env.axil.post_write(channel_address(g + 15, WORD_ALIGN), 32'(0)));
        end
      end
    end
    t = env.axil.post_write(REG_INPUT_MODE, 1);
    while (!t.done) env.wait_cycles(1);
  endtask

  virtual task os_setup();
    env.fe.oversampled = 1;
    env.fe.late_delay  = late_delay;
    pair_skews();
    env.reset(6);
    program_globals();
    env.write(REG_SAT_CODE, 32'(estimate.sat_code));
    program_channels();
    program_pairs();
    commit();
    synchronize();
    wait_lock();
    require_mode(this);
    run_crossings(8);
    check_stop();
    estimate.start(eb_model_seq(env.sb.model));
  endtask

  virtual task run();
    os_setup();
    body();
    run_crossings(16);
    check_cases();
    estimate.stop();
    finish_test();
  endtask

  task check_cases();
    string spread = "";
    for (int t = -8; t <= 8; t++) spread = {spread, $sformatf(" %0d", estimate.t_count[t+8])};
    $display("%s: %s", name, estimate.summary());
    $display("%s: timed words by t from -8 to 8:%s", name, spread);
    if (failure != "") return;
    if (estimate.errors != 0) begin
      failure = $sformatf(
          "%0d time words of the model disagree with the estimate from the sample words",
          estimate.errors
      );
      return;
    end
    if (estimate.words == 0) begin
      failure = "no time word checked";
      return;
    end
    foreach (need[what]) begin
      longint seen = tally(what);
      if (seen < need[what]) begin
        failure = $sformatf("%0d time words %s, at least %0d expected", seen, what, need[what]);
        return;
      end
    end
  endtask

  function longint tally(string what);
    case (what)
      "timed": return estimate.timed;
      "identified": return estimate.identified;
      "untimed for a saturated pulse": return estimate.untimed_satpulse;
      "untimed for a saturated late sample": return estimate.untimed_late_sat;
      "untimed for a clipped value": return estimate.untimed_clip;
      "untimed for a value clipped at 0": return estimate.untimed_clip_low;
      "untimed for a value clipped at 65535": return estimate.untimed_clip_high;
      "untimed for a clipped a": return estimate.untimed_clip_at[0];
      "untimed for a clipped b": return estimate.untimed_clip_at[1];
      "untimed for a clipped c": return estimate.untimed_clip_at[2];
      "untimed for D <= 0": return estimate.untimed_d;
      default: return 0;
    endcase
  endfunction

  // pulse of a primary channel whose maximum is offset steps after the on-time sample of seq
  function void pulse_at(int g, longint seq, int offset, int amplitude);
    longint start = seq * env.fe.steps_per_crossing + offset - env.fe.peak_steps;
    longint start_seq = start / env.fe.steps_per_crossing;
    env.fe.add_pulse(g, start_seq, int'(start - start_seq * env.fe.steps_per_crossing), amplitude);
  endfunction

  function int random_offset();
    int half = env.fe.steps_per_crossing / 2;
    return $urandom_range(0, 2 * half - 1) - half;
  endfunction

  function bit primary(int g);
    return (g / 15) % 2 == 0;
  endfunction
endclass

// Pulses at random phase and amplitude on every primary, with accepts
class eb_test_os_random extends eb_test_os;
  function new(eb_env env);
    super.new(env, "os_random");
    crossings = 300;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    min_events = 5;
    // one build runs each arrangement of the late lane
    late_delay = knobs.seed % 2;
    need["identified"] = 20;
    need["timed"] = 20;
  endfunction

  virtual task body();
    knobs.pulse_per_mille = 25;
    knobs.pulse_min_amplitude = 60;
    knobs.pulse_max_amplitude = 9000;
    knobs.pulse_saturated_per_mille = 40;
    knobs.accepts_on = 1;
    knobs.accept_mean = 20;
    run_crossings(crossings);
    knobs.accepts_on = 0;
    knobs.pulse_per_mille = 0;
  endtask
endclass

// Saturated pulses, and pulses that saturate a late sample only
class eb_test_os_saturated extends eb_test_os;
  function new(eb_env env);
    super.new(env, "os_saturated");
    crossings = 120;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    need["untimed for a saturated pulse"] = 10;
    need["untimed for a saturated late sample"] = 10;
  endfunction

  // With the maximum on the late sample the on-time samples next to it reach 0.92 of the
  // amplitude, so an amplitude just above full scale less the pedestal saturates the late
  // sample alone.
  virtual task body();
    int full = estimate.sat_code - knobs.pedestal;
    int half = env.fe.steps_per_crossing / 2;
    knobs.accepts_on  = 1;
    knobs.accept_mean = 15;
    for (int round = 0; round < crossings / 12; round++) begin
      longint s0 = quiet_seq(4);
      for (int g = 0; g < 15 * knobs.num_slices; g++) begin
        if (!primary(g)) continue;
        if ((g + round) % 2 == 0)
          pulse_at(g, s0, random_offset(), full * (150 + $urandom_range(0, 1850)) / 100);
        else pulse_at(g, s0, half + $urandom_range(0, 8) - 4, full + 120 + $urandom_range(0, 900));
      end
      run_crossings(12);
    end
    knobs.accepts_on = 0;
  endtask
endclass

// a, b or c clipped: partners with their pedestal loaded too high give y' of 0, and pairs with a
// smaller drop clip large pulses at 65535
class eb_test_os_clip extends eb_test_os;
  function new(eb_env env);
    super.new(env, "os_clip");
    crossings = 150;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    for (int c = 0; c < 15; c++) begin
      if (c % 3 == 0) partner_pedestal_step[c] = 400;
      if (c % 3 == 1) pair_drop_step[c] = 2;
    end
    need["untimed for a value clipped at 0"] = 5;
    need["untimed for a value clipped at 65535"] = 5;
    need["untimed for a clipped a"] = 3;
    need["untimed for a clipped b"] = 3;
    need["untimed for a clipped c"] = 3;
    need["timed"] = 5;
  endfunction

  virtual task body();
    knobs.accepts_on  = 1;
    knobs.accept_mean = 15;
    for (int round = 0; round < crossings / 10; round++) begin
      longint s0 = quiet_seq(4);
      for (int g = 0; g < 15 * knobs.num_slices; g++) begin
        int amplitude;
        if (!primary(g)) continue;
        case ((g % 15) % 3)
          0: amplitude = 60 + $urandom_range(0, 700);
          1: amplitude = 3000 + $urandom_range(0, 12000);
          default: amplitude = 100 + $urandom_range(0, 8000);
        endcase
        pulse_at(g, s0, random_offset(), amplitude);
      end
      run_crossings(10);
    end
    knobs.accepts_on = 0;
  endtask
endclass

// D <= 0: partners of even channels with a drop one smaller than the primary's, so y' is twice
// the scale of y and the parabola opens upwards
class eb_test_os_d_nonpositive extends eb_test_os;
  function new(eb_env env);
    super.new(env, "os_d_nonpositive");
    crossings = 120;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    for (int c = 0; c < 15; c += 2) partner_drop_step[c] = 1;
    need["untimed for D <= 0"] = 10;
    need["timed"] = 5;
  endfunction

  virtual task body();
    knobs.accepts_on  = 1;
    knobs.accept_mean = 15;
    for (int round = 0; round < crossings / 10; round++) begin
      longint s0 = quiet_seq(4);
      for (int g = 0; g < 15 * knobs.num_slices; g++)
      if (primary(g)) pulse_at(g, s0, random_offset(), 100 + $urandom_range(0, 5000));
      run_crossings(10);
    end
    knobs.accepts_on = 0;
  endtask
endclass

function automatic eb_test_base create_oversampled_test(string name, eb_env env);
  eb_test_os_random        os_random;
  eb_test_os_saturated     os_saturated;
  eb_test_os_clip          os_clip;
  eb_test_os_d_nonpositive os_d_nonpositive;
  case (name)
    "os_random": begin
      os_random = new(env);
      return os_random;
    end
    "os_saturated": begin
      os_saturated = new(env);
      return os_saturated;
    end
    "os_clip": begin
      os_clip = new(env);
      return os_clip;
    end
    "os_d_nonpositive": begin
      os_d_nonpositive = new(env);
      return os_d_nonpositive;
    end
    default: return null;
  endcase
endfunction
