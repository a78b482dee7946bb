// Time estimate testbench: eb_subtime and the time word of eb_cal
`include "eb_defs.vh"

// Testbench integers carry bit fields, so many of their bits are never read.
/* verilator lint_off UNUSEDSIGNAL */
module eb_subtime_tb;

  localparam int CHANNELS = 15;
  localparam int MAX_SLOTS = 40000;
  localparam int RANDOM_CROSSINGS = 1500;
  localparam int MAX_ERRORS = 20;

  localparam int OFF_FIR = 60;
  localparam int OFF_SAT = 76;
  localparam int OFF_TIME = 78;
  localparam int OFF_RESULT = 79;

  localparam int UNTIMED = 99;

  // ---------------------------------------------------------------------------
  // DUT
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic [`EB_TAG_W-1:0] tag_60;
  logic [`EB_TAG_W-1:0] tag_76;
  logic [`EB_TAG_W-1:0] tag_78;
  logic [15:0] fir_y;
  logic [1:0] fir_set;
  logic fir_corrected;
  logic [15:0] link_y;
  logic link_corrected;
  logic sat_pulse;
  logic link_satpulse;
  logic [4:0] time_t;
  logic time_ok;

  logic dec_id;
  logic dec_peak;
  logic dec_sat;
  logic dec_mid;
  logic [15:0] odd_word;
  logic [9:0] odd_et;
  logic [15:0] even_word;
  logic [9:0] even_et;
  logic [31:0] odd_rdata;
  logic [31:0] even_rdata;

  eb_subtime #(
      .SLICE(1)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_60        (tag_60),
      .tag_76        (tag_76),
      .tag_78        (tag_78),
      .fir_y         (fir_y),
      .fir_set       (fir_set),
      .fir_corrected (fir_corrected),
      .link_y        (link_y),
      .link_corrected(link_corrected),
      .sat_pulse     (sat_pulse),
      .link_satpulse (link_satpulse),
      .time_t        (time_t),
      .time_ok       (time_ok)
  );

  eb_cal #(
      .SLICE(1)
  ) odd_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_write   (1'b0),
      .cfg_read    (1'b0),
      .cfg_addr    (12'h000),
      .cfg_wdata   (32'h0),
      .cfg_wstrb   (4'h0),
      .cfg_rdata   (odd_rdata),
      .tag_60      (tag_60),
      .tag_78      (tag_78),
      .fir_y       (fir_y),
      .dec_id      (dec_id),
      .dec_peak    (dec_peak),
      .dec_sat     (dec_sat),
      .dec_satpulse(1'b0),
      .dec_mid     (dec_mid),
      .time_t      (time_t),
      .time_ok     (time_ok),
      .result_word (odd_word),
      .tower_et    (odd_et)
  );

  // an even slice must send the normal word in every mode
  eb_cal #(
      .SLICE(2)
  ) even_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_write   (1'b0),
      .cfg_read    (1'b0),
      .cfg_addr    (12'h000),
      .cfg_wdata   (32'h0),
      .cfg_wstrb   (4'h0),
      .cfg_rdata   (even_rdata),
      .tag_60      (tag_60),
      .tag_78      (tag_78),
      .fir_y       (fir_y),
      .dec_id      (dec_id),
      .dec_peak    (dec_peak),
      .dec_sat     (dec_sat),
      .dec_satpulse(1'b0),
      .dec_mid     (dec_mid),
      .time_t      (time_t),
      .time_ok     (time_ok),
      .result_word (even_word),
      .tower_et    (even_et)
  );

  // ---------------------------------------------------------------------------
  // schedule: slot s is handled from cycle s, offset 0, on
  int slots;
  int slot_channel[MAX_SLOTS];
  int slot_crossing[MAX_SLOTS];
  bit slot_mode[MAX_SLOTS];
  int slot_a[MAX_SLOTS];  // y' of the slot, the a of the next slot of the channel
  int slot_b[MAX_SLOTS];
  int slot_set[MAX_SLOTS];
  bit slot_corrected_own[MAX_SLOTS];
  bit slot_corrected_link[MAX_SLOTS];
  bit slot_pulse_own[MAX_SLOTS];
  bit slot_pulse_link[MAX_SLOTS];
  bit slot_id[MAX_SLOTS];
  bit slot_mid[MAX_SLOTS];
  bit slot_peak[MAX_SLOTS];
  bit slot_satid[MAX_SLOTS];
  int slot_expected[MAX_SLOTS];  // t, or UNTIMED
  int slot_case[MAX_SLOTS];  // directed case, or -1

  int errors = 0;
  int checked_time = 0;
  int checked_timed = 0;
  int checked_words = 0;
  int checked_time_words = 0;
  int checked_first = 0;
  int t_seen[int];

  // ---------------------------------------------------------------------------
  // directed cases: a = y'[n-1], b = y[n], c = y'[n], then the flags
  typedef struct {
    int a;
    int b;
    int c;
    int set_a;
    int set_c;
    bit corrected_a;
    bit corrected_b;
    bit corrected_c;
    bit pulse_previous;
    bit pulse_own;
    bit pulse_link;
    int expected;
    string name;
  } case_t;

  case_t cases[$];

  function automatic case_t plain(int a, int b, int c, int expected, string name);
    case_t value;
    value.a = a;
    value.b = b;
    value.c = c;
    value.set_a = 0;
    value.set_c = 0;
    value.corrected_a = 0;
    value.corrected_b = 0;
    value.corrected_c = 0;
    value.pulse_previous = 0;
    value.pulse_own = 0;
    value.pulse_link = 0;
    value.expected = expected;
    value.name = name;
    return value;
  endfunction

  task automatic add_cases();
    case_t value;

    // the examples of the interface
    cases.push_back(plain(700, 1000, 700, 0, "example 0"));
    cases.push_back(plain(600, 1000, 800, 1, "example 1.33"));
    cases.push_back(plain(800, 1000, 600, -1, "example -1.33"));
    cases.push_back(plain(604, 1000, 692, 1, "example 0.5"));
    cases.push_back(plain(940, 1000, 740, -3, "example -2.5"));
    cases.push_back(plain(540, 1000, 1140, 8, "example 7.5"));
    cases.push_back(plain(100, 1000, 1600, 8, "example 20"));
    cases.push_back(plain(900, 800, 900, UNTIMED, "example D < 0"));

    // halves and the limit
    cases.push_back(plain(692, 1000, 604, -1, "-0.5"));
    cases.push_back(plain(740, 1000, 940, 3, "2.5"));
    cases.push_back(plain(1000, 1575, 1749, 7, "7.47"));
    cases.push_back(plain(1749, 1575, 1000, -7, "-7.47"));
    cases.push_back(plain(1000, 1300, 1399, 8, "7.94"));
    cases.push_back(plain(1000, 1300, 1400, 8, "8 exactly"));
    cases.push_back(plain(1400, 1300, 1000, -8, "-8 exactly"));
    cases.push_back(plain(1140, 1000, 540, -8, "-7.5"));
    cases.push_back(plain(1600, 1000, 100, -8, "-20"));

    // D at and near zero
    cases.push_back(plain(1000, 1000, 1000, UNTIMED, "D = 0"));
    cases.push_back(plain(1000, 1001, 1002, UNTIMED, "D = 0, N = 2"));
    cases.push_back(plain(999, 1000, 1000, 4, "D = 1"));
    cases.push_back(plain(1000, 1000, 999, -4, "D = 1, N < 0"));
    cases.push_back(plain(1, 32768, 65534, 8, "N = 65533, D = 1"));
    cases.push_back(plain(65534, 32768, 1, -8, "N = -65533, D = 1"));

    // wide values
    cases.push_back(plain(1, 65534, 65534, 4, "N = 65533, D = 65533"));
    cases.push_back(plain(65534, 65534, 1, -4, "N = -65533, D = 65533"));
    cases.push_back(plain(1, 65534, 1, 0, "D = 131066"));
    cases.push_back(plain(1, 65534, 2, 0, "N = 1, D = 131065"));

    // clipped values
    cases.push_back(plain(0, 1000, 800, UNTIMED, "a = 0"));
    cases.push_back(plain(65535, 65534, 65000, UNTIMED, "a = 65535"));
    cases.push_back(plain(600, 0, 800, UNTIMED, "b = 0"));
    cases.push_back(plain(60000, 65535, 61000, UNTIMED, "b = 65535"));
    cases.push_back(plain(600, 1000, 0, UNTIMED, "c = 0"));
    cases.push_back(plain(60000, 65000, 65535, UNTIMED, "c = 65535"));

    // sets
    value = plain(600, 1000, 800, UNTIMED, "set change");
    value.set_a = 0;
    value.set_c = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "set change 3 to 2");
    value.set_a = 3;
    value.set_c = 2;
    cases.push_back(value);
    value = plain(600, 1000, 800, 1, "set 2 kept");
    value.set_a = 2;
    value.set_c = 2;
    cases.push_back(value);

    // correction bits
    value = plain(600, 1000, 800, 1, "all corrected");
    value.corrected_a = 1;
    value.corrected_b = 1;
    value.corrected_c = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "a corrected only");
    value.corrected_a = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "b corrected only");
    value.corrected_b = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "c corrected only");
    value.corrected_c = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "b uncorrected only");
    value.corrected_a = 1;
    value.corrected_c = 1;
    cases.push_back(value);

    // saturation
    value = plain(600, 1000, 800, UNTIMED, "own satpulse of n");
    value.pulse_own = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "own satpulse of n-1");
    value.pulse_previous = 1;
    cases.push_back(value);
    value = plain(600, 1000, 800, UNTIMED, "primary satpulse");
    value.pulse_link = 1;
    cases.push_back(value);
  endtask

  // ---------------------------------------------------------------------------
  // independent estimate from the rule of the interface
  function automatic int estimate(int a, int b, int c);
    int n = c - a;
    int d = 2 * b - a - c;
    int magnitude = (n < 0) ? -n : n;
    int m;
    if (d <= 0) return UNTIMED;
    m = (8 * magnitude + d) / (2 * d);
    if (m > 8) m = 8;
    return (n < 0) ? -m : m;
  endfunction

  function automatic bit clipped(int value);
    return (value == 0) || (value == 65535);
  endfunction

  // Walk the slots in order with a history per channel, as the interface
  // describes it, and give every slot its expected result.
  task automatic expect_all();
    int last_y[CHANNELS];
    int last_set[CHANNELS];
    bit last_corrected[CHANNELS];
    bit last_pulse[CHANNELS];
    int a;
    int b;
    int c;
    int channel;
    bit ok;

    for (int k = 0; k < CHANNELS; k++) begin
      last_y[k] = 0;
      last_set[k] = 0;
      last_corrected[k] = 0;
      last_pulse[k] = 0;
    end

    for (int s = 0; s < slots; s++) begin
      channel = slot_channel[s];
      a = last_y[channel];
      b = slot_b[s];
      c = slot_a[s];
      ok = !clipped(a) && !clipped(b) && !clipped(c);
      ok = ok && (last_set[channel] == slot_set[s]);
      ok = ok && (last_corrected[channel] == slot_corrected_link[s]);
      ok = ok && (slot_corrected_link[s] == slot_corrected_own[s]);
      ok = ok && !last_pulse[channel] && !slot_pulse_own[s] && !slot_pulse_link[s];
      slot_expected[s] = ok ? estimate(a, b, c) : UNTIMED;

      last_y[channel] = c;
      last_set[channel] = slot_set[s];
      last_corrected[channel] = slot_corrected_own[s];
      last_pulse[channel] = slot_pulse_own[s];
    end
  endtask

  // ---------------------------------------------------------------------------
  // stimulus
  function automatic int random_value();
    int choice = $urandom_range(99);
    if (choice < 3) return 0;
    if (choice < 6) return 65535;
    if (choice < 30) return $urandom_range(65535);
    return $urandom_range(4000, 200);
  endfunction

  task automatic add_slot(int channel, int crossing, bit mode);
    int s = slots;
    slot_channel[s] = channel;
    slot_crossing[s] = crossing;
    slot_mode[s] = mode;
    slot_a[s] = random_value();
    slot_b[s] = random_value();
    slot_set[s] = ($urandom_range(99) < 85) ? 0 : $urandom_range(3);
    slot_corrected_own[s] = $urandom_range(99) < 10;
    slot_corrected_link[s] = slot_corrected_own[s] ^ ($urandom_range(99) < 5);
    slot_pulse_own[s] = $urandom_range(99) < 5;
    slot_pulse_link[s] = $urandom_range(99) < 5;
    slot_id[s] = $urandom_range(99) < 70;
    slot_mid[s] = $urandom_range(99) < 10;
    slot_peak[s] = 1'($urandom_range(1));
    slot_satid[s] = 1'($urandom_range(1));
    slot_case[s] = -1;
    slots++;
  endtask

  task automatic add_crossing(int crossing, bit mode);
    for (int k = 0; k < CHANNELS; k++) add_slot(k, crossing, mode);
  endtask

  // Most random slots get a, b and c of a chosen N and D > 0 around a random
  // base, so that every t from -8 to 8 comes up. The a of a slot is the c of
  // the slot before of its channel, which must not be a directed one.
  task automatic shape_pulses(int first, int last);
    int previous[CHANNELS];
    int channel;
    int d;
    int n;
    int a;
    int c;
    int b;

    for (int k = 0; k < CHANNELS; k++) previous[k] = -1;
    for (int s = first; s < last; s++) begin
      channel = slot_channel[s];
      if (previous[channel] >= 0 && $urandom_range(99) < 60) begin
        d = ($urandom_range(9) == 0) ? $urandom_range(60000, 1) : $urandom_range(2000, 1);
        n = int'($urandom_range(6 * d)) - 3 * d;
        if ($urandom_range(9) == 0) n = int'($urandom_range(20 * d)) - 10 * d;
        a = $urandom_range(60000, 1);
        c = a + n;
        if (((d + a + c) % 2) != 0) d++;
        b = (d + a + c) / 2;
        if (c >= 1 && c <= 65534 && b >= 1 && b <= 65534) begin
          slot_a[previous[channel]] = a;
          slot_a[s] = c;
          slot_b[s] = b;
        end
      end
      previous[channel] = s;
    end
  endtask

  // Crossing 0 after reset gives D > 0 with clear flags for any a, so only a
  // history that reads as zero leaves it untimed.
  task automatic first_crossing();
    for (int k = 0; k < CHANNELS; k++) begin
      slot_a[k] = 30000 + 16 * k;
      slot_b[k] = 60000;
      slot_set[k] = 0;
      slot_corrected_own[k] = 1'b0;
      slot_corrected_link[k] = 1'b0;
      slot_pulse_own[k] = 1'b0;
      slot_pulse_link[k] = 1'b0;
    end
  endtask

  // Crossing 0 after reset, then the directed cases on channel k % 15 in
  // crossing pairs, then random crossings with a short crossing of one cycle
  // in the middle (the first BCR after reset), where channel 0 is handled
  // in two cycles in a row and the others skip a crossing.
  task automatic build_first_run();
    int crossing = 0;
    int index;
    int s;
    int start;

    slots = 0;
    add_crossing(crossing++, 1'b1);
    first_crossing();

    for (int group = 0; group * CHANNELS < cases.size(); group++) begin
      start = slots;
      add_crossing(crossing++, 1'b1);
      add_crossing(crossing++, 1'b1);
      for (int k = 0; k < CHANNELS; k++) begin
        index = group * CHANNELS + k;
        if (index < cases.size()) begin
          s = start + k;
          slot_a[s] = cases[index].a;
          slot_set[s] = cases[index].set_a;
          slot_corrected_own[s] = cases[index].corrected_a;
          slot_pulse_own[s] = cases[index].pulse_previous;
          s = start + CHANNELS + k;
          slot_b[s] = cases[index].b;
          slot_a[s] = cases[index].c;
          slot_set[s] = cases[index].set_c;
          slot_corrected_link[s] = cases[index].corrected_b;
          slot_corrected_own[s] = cases[index].corrected_c;
          slot_pulse_own[s] = cases[index].pulse_own;
          slot_pulse_link[s] = cases[index].pulse_link;
          slot_id[s] = 1'b1;
          slot_mid[s] = 1'b0;
          slot_case[s] = index;
        end
      end
    end

    start = slots;
    for (int k = 0; k < RANDOM_CROSSINGS; k++) begin
      if (k == RANDOM_CROSSINGS / 2) begin
        add_slot(0, crossing++, 1'b1);
      end
      add_crossing(crossing++, ($urandom_range(99) < 80));
    end
    shape_pulses(start, slots);
  endtask

  // after the second reset: random crossings only, every one oversampled
  task automatic build_second_run();
    slots = 0;
    for (int k = 0; k < 200; k++) add_crossing(k, 1'b1);
    shape_pulses(0, slots);
    first_crossing();
  endtask

  // ---------------------------------------------------------------------------
  // drive and check
  function automatic bit [`EB_TAG_W-1:0] make_tag(int s);
    bit [`EB_TAG_W-1:0] tag = '0;
    if (s < 0 || s >= slots) return tag;
    tag[`EB_TAG_PHASE] = 4'(slot_channel[s]);
    tag[`EB_TAG_CROSSING] = 12'(slot_crossing[s]);
    tag[`EB_TAG_INDEX] = 12'(slot_crossing[s]);
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    tag[`EB_TAG_OVERSAMPLED] = slot_mode[s];
    return tag;
  endfunction

  function automatic bit in_run(int s);
    return s >= 0 && s < slots;
  endfunction

  task automatic drive(int cycle);
    int s;

    tag_60 = make_tag(cycle - OFF_FIR);
    tag_76 = make_tag(cycle - OFF_SAT);
    tag_78 = make_tag(cycle - OFF_TIME);

    // Junk outside the run, with set 0 and no correction so that a write of
    // it to the history would make the first crossing timed.
    s = cycle - OFF_FIR;
    fir_y = in_run(s) ? 16'(slot_a[s]) : 16'($urandom);
    link_y = in_run(s) ? 16'(slot_b[s]) : 16'($urandom);
    fir_set = in_run(s) ? 2'(slot_set[s]) : 2'd0;
    fir_corrected = in_run(s) ? slot_corrected_own[s] : 1'b0;
    link_corrected = in_run(s) ? slot_corrected_link[s] : 1'b0;

    s = cycle - OFF_SAT;
    sat_pulse = in_run(s) ? slot_pulse_own[s] : 1'($urandom);
    link_satpulse = in_run(s) ? slot_pulse_link[s] : 1'($urandom);

    s = cycle - OFF_TIME;
    dec_id = in_run(s) ? slot_id[s] : 1'($urandom);
    dec_mid = in_run(s) ? slot_mid[s] : 1'($urandom);
    dec_peak = in_run(s) ? slot_peak[s] : 1'($urandom);
    dec_sat = in_run(s) ? slot_satid[s] : 1'($urandom);
  endtask

  function automatic string label(int s);
    if (slot_case[s] < 0) return "";
    return $sformatf(" (%s)", cases[slot_case[s]].name);
  endfunction

  task automatic fail(string message);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s", message);
  endtask

  task automatic check_time(int cycle, int run);
    int s = cycle - OFF_TIME;
    int expected;
    int seen_t = int'($signed(time_t));

    if (!in_run(s)) begin
      if (time_ok !== 1'b0 || time_t !== 5'd0)
        fail($sformatf(
             "run %0d cycle %0d: time_ok %b t %0d outside the run", run, cycle, time_ok, seen_t));
      return;
    end

    expected = slot_expected[s];
    checked_time++;
    if (slot_crossing[s] == 0) checked_first++;
    if (expected != UNTIMED) begin
      checked_timed++;
      t_seen[expected] = 1;
    end
    if (slot_case[s] >= 0 && cases[slot_case[s]].expected != expected)
      fail($sformatf(
           "case '%s': the model gives %0d, the table %0d",
           cases[slot_case[s]].name,
           expected,
           cases[slot_case[s]].expected
           ));

    if (expected == UNTIMED) begin
      if (time_ok !== 1'b0 || time_t !== 5'd0)
        fail($sformatf(
             "run %0d crossing %0d channel %0d%s: expected untimed, seen time_ok %b t %0d",
             run,
             slot_crossing[s],
             slot_channel[s],
             label(
                 s
             ),
             time_ok,
             seen_t
             ));
    end else if (time_ok !== 1'b1 || seen_t != expected) begin
      fail($sformatf(
           "run %0d crossing %0d channel %0d%s: expected t %0d, seen time_ok %b t %0d",
           run,
           slot_crossing[s],
           slot_channel[s],
           label(
               s
           ),
           expected,
           time_ok,
           seen_t
           ));
    end
  endtask

  function automatic int normal_et(int s);
    if (slot_mid[s]) return 0;
    return (slot_a[s] > 1023) ? 1023 : slot_a[s];
  endfunction

  task automatic check_word(int cycle, int run);
    int s = cycle - OFF_RESULT;
    bit timed;
    int t;
    bit [15:0] time_word;
    bit [15:0] normal_word;
    bit [9:0] normal_tower;

    if (!in_run(s)) begin
      if (odd_word !== 16'h0 || odd_et !== 10'h0 || even_word !== 16'h0 || even_et !== 10'h0)
        fail($sformatf("run %0d cycle %0d: result words outside the run", run, cycle));
      return;
    end

    normal_word = 16'(normal_et(s));
    normal_word[10] = slot_id[s];
    normal_word[11] = slot_peak[s];
    normal_word[12] = slot_satid[s];
    normal_word[14] = slot_mid[s];
    normal_tower = slot_id[s] ? 10'(normal_et(s)) : 10'h0;

    timed = slot_id[s] && (slot_expected[s] != UNTIMED);
    t = timed ? slot_expected[s] : 0;
    time_word = 16'h0;
    time_word[4:0] = 5'(t);
    time_word[5] = timed;
    time_word[10] = slot_id[s];
    time_word[14] = slot_mid[s];

    checked_words++;
    if (slot_mode[s]) begin
      checked_time_words++;
      if (odd_word !== time_word || odd_et !== time_word[9:0])
        fail($sformatf(
             "run %0d crossing %0d channel %0d: odd slice word %h tower %h, expected %h",
             run,
             slot_crossing[s],
             slot_channel[s],
             odd_word,
             odd_et,
             time_word
             ));
    end else if (odd_word !== normal_word || odd_et !== normal_tower) begin
      fail($sformatf(
           "run %0d crossing %0d channel %0d: odd slice normal word %h tower %h, expected %h %h",
           run,
           slot_crossing[s],
           slot_channel[s],
           odd_word,
           odd_et,
           normal_word,
           normal_tower
           ));
    end
    if (even_word !== normal_word || even_et !== normal_tower)
      fail($sformatf(
           "run %0d crossing %0d channel %0d: even slice word %h tower %h, expected %h %h",
           run,
           slot_crossing[s],
           slot_channel[s],
           even_word,
           even_et,
           normal_word,
           normal_tower
           ));
  endtask

  task automatic run_slots(int run, int tail);
    expect_all();
    for (int cycle = 0; cycle < slots + tail; cycle++) begin
      @(negedge clk);
      rst_n = 1'b1;
      check_time(cycle, run);
      check_word(cycle, run);
      drive(cycle);
    end
  endtask

  task automatic reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    repeat (cycles) @(negedge clk);
  endtask

  // ---------------------------------------------------------------------------
  initial begin
    tag_60 = '0;
    tag_76 = '0;
    tag_78 = '0;
    drive(-1000);
    add_cases();

    reset(4);
    build_first_run();
    run_slots(1, 0);

    // The reset comes with the pipeline full, and the second run must see
    // neither its contents nor the history of the first.
    reset(3);
    build_second_run();
    run_slots(2, OFF_RESULT + 4);

    for (int t = -8; t <= 8; t++) begin
      if (!t_seen.exists(t)) fail($sformatf("no timed crossing with t = %0d", t));
    end
    if (checked_first != 2 * CHANNELS) fail("the first crossing after reset was not checked");

    $display("checked %0d estimates (%0d timed, %0d directed), %0d result words (%0d time words)",
             checked_time, checked_timed, cases.size(), checked_words, checked_time_words);
    if (errors > 0) $fatal(1, "FAIL subtime: %0d errors", errors);
    $display("PASS subtime");
    $finish;
  end

endmodule
