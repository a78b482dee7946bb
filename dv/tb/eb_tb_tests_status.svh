// Status reads of the random and pedestal tests, and the rate-meter test

class eb_status_reads;
  eb_test_base test;
  eb_env       env;
  eb_knobs     knobs;
  int          spy_post    = 16;
  int          busy_level;
  int          busy_queue;
  int          steps;
  int          busy_rules  = 0;

  // Busy is compared with +STATUS_BUSY=1 only, so that a test runs once for its status reads and
  // once more, on the same stimulus, for busy.
  function new(eb_test_base test);
    this.test = test;
    env = test.env;
    knobs = test.knobs;
    void'($value$plusargs("STATUS_BUSY=%d", busy_rules));
    eb_model_status_enable(env.sb.model, 1, busy_rules);
  endfunction

  // pedestal reads now and then, a spy capture every sixth step and a backlog every tenth
  task step();
    steps++;
    if ($urandom_range(0, 1) == 0) read_pedestals(4);
    if (steps % 6 == 2) spy_capture(24);
    if (steps % 10 == 5) backlog();
  endtask

  function longint stat(int which);
    return eb_model_status_stat(env.sb.model, which);
  endfunction

  // a level under half an event, so that the level rule switches busy while each event streams out
  task program_busy();
    int event_beats = (15 * knobs.num_slices * 6 + 3) / 4 + 3;
    busy_level = $urandom_range(1, event_beats / 2);
    busy_queue = $urandom_range(1, 16);
    void'(env.axil.post_write(REG_BUSY_CONFIG, 32'(busy_level) | (32'(busy_queue) << 16)));
  endtask

  // TREADY held low while accepts arrive every three crossings. The output
  // stage and the 16 descriptor slots take the first 17, and the model allows
  // one more, so BUSY_CONFIG.queue + 2 further accepts make the queue provably
  // hold at least BUSY_CONFIG.queue entries (or open a run once it is full).
  // We need this on the small build, where an event may load both of its
  // derandomizer groups as it starts, so the level rule alone never settles busy.
  task backlog();
    int accepts = 17 + busy_queue + 2;
    env.sink.stalled = 1;
    repeat (accepts) begin
      test.accept();
      test.run_crossings(3);
    end
    test.run_crossings(2);
    env.sink.stalled = 0;
  endtask

  task read_pedestals(int channels);
    bit [31:0] value;
    repeat (channels) begin
      int g = $urandom_range(0, 15 * knobs.num_slices - 1);
      env.read(channel_address(g, WORD_PED_VALUE), value);
      env.read(channel_address(g, WORD_PED_AVERAGE), value);
    end
  endtask

  // arm, let the ring fill, trigger by command, then read a stretch of every ring once frozen
  task spy_capture(int words);
    bit [31:0] value;
    env.write(REG_COMMAND, 32'h4);
    test.run_crossings(34);
    env.write(REG_COMMAND, 32'h2);
    test.run_crossings(spy_post + 8);
    for (int s = 0; s < knobs.num_slices; s++) begin
      env.write(lane_address(s, WORD_SPY_ADDR), 32'($urandom_range(0, 511)));
      repeat (words) env.read(lane_address(s, WORD_SPY_DATA), value);
      env.read(lane_address(s, WORD_SPY_ADDR), value);
    end
  endtask

  function void report();
    $display(
        "status: %0d pedestal reads, %0d SPY_DATA reads (%0d of a frozen ring), %0d RATE reads (%0d left open), %0d reads cut off, busy compared on %0d edges high and %0d low",
        stat(STATUS_PED_COMPARED), stat(STATUS_SPY_COMPARED), stat(STATUS_SPY_FROZEN), stat(
        STATUS_RATE_COMPARED), stat(STATUS_RATE_OPEN), stat(STATUS_READS_OPEN), stat(
        STATUS_BUSY_HIGH), stat(STATUS_BUSY_LOW));
  endfunction

  // fails the test when a comparison it relies on never ran
  task require(bit pedestal, bit spy, bit rate, bit busy);
    report();
    if (pedestal && stat(STATUS_PED_COMPARED) == 0) test.fail("no pedestal read compared");
    if (spy && stat(STATUS_SPY_FROZEN) == 0)
      test.fail("no SPY_DATA read of a frozen ring compared");
    if (rate && stat(STATUS_RATE_COMPARED) == 0) test.fail("no RATE read compared");
    if (busy && busy_rules && (stat(STATUS_BUSY_HIGH) == 0 || stat(STATUS_BUSY_LOW) == 0))
      test.fail("busy not compared both high and low after the first 128 crossings");
  endtask
endclass

// Rate meters: thresholds and gates, every channel read after each gate
class eb_test_rate_meter extends eb_test_base;
  eb_status_reads status;

  function new(eb_env env);
    super.new(env, "rate_meter");
    min_events = 2;
    // an orbit long enough to read every channel of the large build well inside one gate
    knobs.orbit_length = 100;
    env.fe.orbit_length = 100;
    status = new(this);
  endfunction

  task read_rates();
    bit [31:0] value;
    env.wait_front_end(15, 0);
    for (int g = 0; g < 15 * knobs.num_slices; g++) env.read(REG_RATE + 16'(4 * g), value);
  endtask

  // gates that start within the longer of the old and new gate after a commit are left open by
  // the model, so reads start once a few whole gates have passed
  task gates(int threshold, int gate, int settle, int rounds);
    env.write(REG_RATE_CONFIG, 32'(threshold) | (32'(gate) << 16));
    commit();
    env.wait_front_end(0, 0);
    run_crossings(settle * knobs.orbit_length);
    repeat (rounds) read_rates();
  endtask

  virtual task body();
    // every crossing counts at threshold 0, so each count is the gate length
    gates(0, 1, 2, 2);
    knobs.pulse_per_mille = 20;
    gates(1, 2, 5, 4);
    accept();
    knobs.pulse_saturated_per_mille = 100;
    gates(300, 0, 3, 2);
    gates(1023, 3, 7, 3);
    accept();
    knobs.pulse_per_mille = 0;
    run_crossings(25);
    status.require(0, 0, 1, 0);
  endtask
endclass

function automatic eb_test_base create_status_test(string name, eb_env env);
  eb_test_rate_meter rate_meter;
  case (name)
    "rate_meter": begin
      rate_meter = new(env);
      return rate_meter;
    end
    default: return null;
  endcase
endfunction
