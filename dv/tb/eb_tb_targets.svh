// Target measurements: latency, readout throughput, identification efficiency, cycle counts

class eb_target_pulse;
  int     channel;
  int     population;
  int     amplitude;
  int     phase_steps;  // pulse maximum minus the sampling instant of the right crossing
  longint right;
  longint slot;
  longint window_low;
  longint window_high;
  bit     good;
  string  assigned;
endclass

// Watches the block every edge: the front-end timeline, the frames as they leave, busy,
// accepts and events
class eb_target_test extends eb_test_base;
  int            tower_lanes;
  int            channels;

  // front-end crossing seq to its phase-0 edge and crossing number
  longint        ring_seq             [256];
  longint        ring_t0              [256];
  int            ring_crossing        [256];

  // frame capture
  int            word_index                       = -1;
  longint        header_cycle;
  bit     [15:0] frame_words          [ 12] [14];
  int            tower_et             [240];
  longint        frames_decoded;
  longint        frames_unmapped;
  longint        headers_off_phase;
  longint        edges;

  // strobes, busy and events
  longint        accepts_sent;
  longint        busy_fall_seq                    = -1;
  bit            busy_counting;
  bit            busy_count_from_fall;
  bit            busy_count_armed;
  bit            busy_in_crossing;
  longint        busy_crossings;
  longint        counted_crossings;
  bit            decode_events;
  longint        events_decoded;
  longint        next_event_number;
  longint        event_number_gaps;
  longint        event_length_errors;
  longint        events_overflow;
  longint        events_data_lost;
  longint        events_accept_lost;
  longint        events_empty;
  longint        record_events;
  longint        record_event_beats;
  longint        record_event_cycles;
  int            full_event_beats;

  function new(eb_env env, string name);
    super.new(env, name);
    tower_lanes = 3 * knobs.num_slices / 4;
    channels = 15 * knobs.num_slices;
    foreach (ring_seq[i]) ring_seq[i] = -1;
  endfunction

  virtual task run();
    start_observer();
    setup();
    body();
    end_test();
    evaluate();
    report();
  endtask

  // The DUT outputs are read on the rising edge like the scoreboard reads them. After the
  // scoreboard's sampled event they may already hold the next values.
  task start_observer();
    fork
      forever begin
        @(posedge env.port.clk);
        observe();
      end
    join_none
  endtask

  // Hooks
  virtual function void evaluate();
  endfunction

  virtual function void frame_seen(longint seq);
  endfunction

  // Per-edge observation
  function void observe();
    edges++;
    if (env.port.rst_n !== 1'b1 || !env.fe.running) begin
      word_index = -1;
      busy_fall_seq = -1;
      foreach (ring_seq[i]) ring_seq[i] = -1;
      return;
    end

    // timeline
    if (env.fe.phase == 0) begin
      ring_seq[ring_index(env.fe.seq)] = env.fe.seq;
      ring_t0[ring_index(env.fe.seq)] = edges;
      ring_crossing[ring_index(env.fe.seq)] = env.fe.crossing;
    end

    // frames
    if (env.port.lane_sof === 1'b1) begin
      word_index   = 0;
      header_cycle = edges;
    end else if (word_index >= 0 && word_index < 14) begin
      word_index++;
    end else begin
      word_index = -1;
    end
    if (word_index >= 0 && word_index <= 13)
      for (int t = 0; t < tower_lanes; t++) begin
        frame_words[t][word_index] = env.port.tower_data[16*t+:16];
      end
    if (word_index == 13) decode_frame();

    // busy per crossing, optionally from the first crossing after busy first falls
    if (busy_fall_seq < 0 && env.port.busy === 1'b0) begin
      busy_fall_seq = env.fe.seq;
      if (busy_count_from_fall) busy_count_armed = 1;
    end
    if (env.fe.phase == 0) begin
      busy_in_crossing = 0;
      if (busy_count_armed) busy_counting = 1;
      busy_count_armed = 0;
    end
    if (env.port.busy !== 1'b0) busy_in_crossing = 1;
    if (env.fe.phase == 14 && busy_counting) begin
      counted_crossings++;
      if (busy_in_crossing) busy_crossings++;
    end

    // accepts and events
    if (env.port.l1a_strobe === 1'b1) accepts_sent++;
    while (decode_events && env.events.events.size() != 0) begin
      decode_event(env.events.events.pop_front());
    end
  endfunction

  function int ring_index(longint seq);
    return int'(seq & 255);
  endfunction

  function longint seq_of_crossing(int crossing);
    for (longint s = env.fe.seq; s >= env.fe.seq - 40 && s >= 0; s--) begin
      if (ring_seq[ring_index(s)] == s && ring_crossing[ring_index(s)] == crossing) return s;
    end
    return -1;
  endfunction

  function void decode_frame();
    bit     [ 15:0] header = frame_words[0][0];
    bit     [207:0] payload;
    longint         seq;
    int             now;
    if (header[3]) return;
    // 105 cycles are seven crossings, so a valid header leaves in a phase-0 cycle
    now = ring_index(env.fe.seq);
    if (ring_seq[now] != env.fe.seq || ring_t0[now] != header_cycle) headers_off_phase++;
    seq = seq_of_crossing(int'(header[15:4]));
    if (seq < 0) begin
      frames_unmapped++;
      return;
    end
    for (int t = 0; t < tower_lanes; t++) begin
      for (int k = 1; k <= 13; k++) payload[207-16*(k-1)-:16] = frame_words[t][k];
      for (int j = 0; j < 20; j++) tower_et[20*t+j] = int'(payload[207-10*j-:10]);
    end
    frames_decoded++;
    frame_seen(seq);
  endfunction

  // payload word that holds the last bit of a channel's tower ET
  function int et_last_word(int g);
    return 1 + (9 + 10 * (g % 20)) / 16;
  endfunction

  function void decode_event(eb_event_record record);
    bit     [63:0] first;
    bit     [63:0] second;
    bit     [63:0] trailer;
    bit     [ 7:0] flags;
    longint        number;
    int            size = record.beats.size();
    events_decoded++;
    if (size < 3) begin
      event_length_errors++;
      return;
    end
    first   = record.beats[0];
    second  = record.beats[1];
    trailer = record.beats[size-1];
    number  = longint'(first[39:16]);
    flags   = second[39:32];
    if (number != next_event_number) event_number_gaps++;
    next_event_number = number + 1;
    if (flags[0]) events_overflow++;
    if (flags[1]) events_data_lost++;
    if (flags[2]) events_accept_lost++;
    if (flags[5]) events_empty++;
    if (!flags[5]) begin
      record_events++;
      record_event_beats += size;
      record_event_cycles += record.last_cycle - record.first_cycle + 1;
    end
    if (int'(trailer[15:0]) != size) event_length_errors++;
    else if (flags[5] && size != 3) event_length_errors++;
    else if (!flags[5] && full_event_beats > 0 && size != full_event_beats) event_length_errors++;
  endfunction

  // beats of an event with records: two header beats, the records and the trailer
  function int event_beats(int window);
    return 3 + (channels * (window + 1) + 3) / 4;
  endfunction

  // Lines that dv/scripts/target_report.py collects
  function void target_line(string id, string figure, string requirement, bit met);
    string verdict = met ? "met" : "MISSED";
    $display("target %s %s: measured %s, requirement %s, %s", id, name, figure, requirement,
             verdict);
  endfunction

  function void check_capture();
    if (headers_off_phase != 0 && env.sb.mismatches() == 0)
      failure = $sformatf(
          "frame capture out of step with the scoreboard: %0d headers outside phase 0",
          headers_off_phase
      );
    else if (frames_unmapped != 0)
      failure = $sformatf(
          "%0d valid frames carry a crossing number the front end did not send", frames_unmapped
      );
  endfunction

  function string percent(real part, real whole);
    if (whole == 0) return "n/a";
    return $sformatf("%0.3f %%", 100.0 * part / whole);
  endfunction

  // waits for the front end to start a crossing
  task wait_crossing_start();
    while (env.fe.next_phase() != 0) env.wait_cycles(1);
  endtask

  task end_test();
    drain();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0 && failure == "")
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
  endtask
endclass

// PF-01: cycles from the nominal input word of the peak sample to its tower ET and frame header.
// latency_os runs the same rounds in oversampled mode. There the partner slots carry the time
// field, which is nonzero only where the primary identifies a pulse, so a partner is measured
// from its late word of the peak crossing like a primary from its on-time word.
class eb_test_latency extends eb_target_test;
  localparam bit [15:0] REG_INPUT_MODE = 16'h008C;
  localparam int HEADER_CYCLES = 105;
  localparam longint NO_SEQ = 64'h7FFF_FFFF_FFFF_FFFF;

  bit     oversampled;
  int     et_min            [240];
  int     et_max            [240];
  int     header_min        [240];
  int     header_max        [240];
  int     offset_min        [240];
  int     offset_max        [240];
  int     samples           [240];
  int     spec_misses;
  int     round_errors;
  int     time_field_errors;
  int     rounds;
  longint round_seq                = -1;
  int     round_hits        [240];
  string  stage;

  // valid frames by the mode of their crossing (normal, oversampled, during a change)
  longint normal_from              = -1;
  longint normal_to                = -1;
  longint oversampled_from         = -1;
  longint header_frames     [  3];
  longint header_misses;

  function new(eb_env env, string name);
    super.new(env, name);
    oversampled = name == "latency_os";
    min_events  = 1;
    foreach (et_min[g]) begin
      et_min[g] = 1 << 30;
      et_max[g] = -(1 << 30);
      header_min[g] = 1 << 30;
      header_max[g] = -(1 << 30);
      offset_min[g] = 1 << 30;
      offset_max[g] = -(1 << 30);
    end
  endfunction

  function bit partner(int g);
    return oversampled && (g / 15) % 2 == 1;
  endfunction

  function int frame_mode(longint seq);
    if (oversampled_from >= 0 && seq >= oversampled_from) return 1;
    if (normal_from >= 0 && seq >= normal_from && seq < normal_to) return 0;
    return 2;
  endfunction

  // time field of a partner slot: timed bit set, bits 9:6 zero, t from -8 to 8
  function bit time_field(int value);
    bit [9:0] field = 10'(value);
    int t = int'(signed'(field[4:0]));
    return field[9:6] == 0 && field[5] && t >= -8 && t <= 8;
  endfunction

  function void check_header(longint seq);
    int mode = frame_mode(seq);
    int cycles = int'(header_cycle - ring_t0[ring_index(seq)]);
    header_frames[mode]++;
    if (cycles == HEADER_CYCLES) return;
    header_misses++;
    if (header_misses <= 10)
      env.sb.note($sformatf(
                  "%s: header of crossing seq %0d leaves %0d cycles after its T0, expected %0d",
                  name,
                  seq,
                  cycles,
                  HEADER_CYCLES
                  ));
  endfunction

  virtual function void frame_seen(longint seq);
    longint t0;
    if (ring_seq[ring_index(seq)] == seq) check_header(seq);
    if (round_seq < 0 || seq < round_seq - 3 || seq > round_seq + 3) return;
    if (ring_seq[ring_index(round_seq)] != round_seq) return;
    t0 = ring_t0[ring_index(round_seq)];
    for (int g = 0; g < channels; g++) begin
      longint input_cycle;
      int     et_latency;
      int     header_latency;
      int     offset;
      int     fixed;
      if (tower_et[g] == 0) continue;
      input_cycle = t0 + longint'(g) % 15;
      et_latency = int'(header_cycle + longint'(et_last_word(g)) - input_cycle);
      header_latency = int'(header_cycle - input_cycle);
      offset = int'(seq - round_seq);
      round_hits[g]++;
      samples[g]++;
      if (et_latency < et_min[g]) et_min[g] = et_latency;
      if (et_latency > et_max[g]) et_max[g] = et_latency;
      if (header_latency < header_min[g]) header_min[g] = header_latency;
      if (header_latency > header_max[g]) header_max[g] = header_latency;
      if (offset < offset_min[g]) offset_min[g] = offset;
      if (offset > offset_max[g]) offset_max[g] = offset;

      if (partner(g) && !time_field(tower_et[g])) begin
        time_field_errors++;
        if (time_field_errors <= 10)
          env.sb.note($sformatf(
                      "%s (%s): partner %0d shows %03x in the frame of seq %0d, not a time field",
                      name,
                      stage,
                      g,
                      tower_et[g],
                      seq
                      ));
      end

      // fixed latency of the interface: header at T0(n) + 105, payload word k at T0(n) + 105 + k
      fixed = HEADER_CYCLES + et_last_word(g) - g % 15;
      if (offset != 0 || et_latency != fixed) begin
        spec_misses++;
        if (spec_misses <= 10) begin
          string text;
          text = $sformatf("%s (%s): slot of channel %0d, crossing seq %0d, ", name, stage, g,
                           round_seq);
          text = {text, $sformatf("in the frame of seq %0d, ", seq)};
          text = {
            text,
            $sformatf(
                "%0d cycles after its input word, %0d by the fixed latency", et_latency, fixed
            )
          };
          env.sb.note(text);
        end
      end
    end
  endfunction

  // A spike on one crossing, or a CR-RC^2 pulse whose maximum falls on a sampling instant, on
  // every channel. Either way the crossing of the largest input sample is the one identified.
  // A partner lane takes the pulses of its primary by itself. For the spike we put half the
  // primary's amplitude on the partner's late word of the same crossing, which keeps a, b and c
  // of the time estimate above zero and D positive for both coefficient settings.
  task round(bit spike);
    longint m = quiet_seq(8);
    foreach (round_hits[g]) round_hits[g] = 0;
    for (int g = 0; g < channels; g++) begin
      int amplitude = 1500 + 40 * g;
      if (partner(g)) begin
        if (spike)
          env.fe.set_sample(g, m, env.fe.lanes[g/15].pedestal[g%15] + (amplitude - 40 * 15) / 2);
      end else if (spike) begin
        env.fe.set_sample(g, m, env.fe.lanes[g/15].pedestal[g%15] + amplitude);
      end else begin
        longint steps = longint'(env.fe.steps_per_crossing);
        longint start = m * steps - longint'(40 * env.fe.steps_per_ns);
        longint slot = start / steps;
        env.fe.add_pulse(g, slot, int'(start - slot * steps), amplitude);
      end
    end
    round_seq = m;
    wait_seq(m + 12);
    for (int g = 0; g < channels; g++) begin
      if (round_hits[g] == 1) continue;
      round_errors++;
      if (round_errors <= 10) begin
        string text;
        text = $sformatf(
            "%s (%s): channel %0d shows a nonzero slot in %0d frames ",
            name,
            stage,
            g,
            round_hits[g]
        );
        env.sb.note({text, $sformatf("around crossing seq %0d, expected 1", m)});
      end
    end
    round_seq = -1;
    rounds++;
  endtask

  task rounds_of(string what);
    stage = what;
    for (int i = 0; i < 2; i++) begin
      round(1);
      round(0);
    end
    accept();
    run_crossings(4);
  endtask

  // Set-up after a reset. In oversampled mode the front end pairs its lanes from the start and
  // INPUT_MODE is committed once the lanes have locked, so a few crossings of normal frames come
  // first. The late lanes have skew 0 like the others, which the window allows.
  task configure();
    normal_from = -1;
    oversampled_from = -1;
    env.fe.oversampled = oversampled;
    env.fe.late_delay = 0;
    setup();
    normal_from = env.fe.seq;
    normal_to   = NO_SEQ;
    if (!oversampled) return;

    run_crossings(8);
    normal_to = env.fe.seq;
    env.write(REG_INPUT_MODE, 1);
    commit();
    require_mode(this);
    run_crossings(knobs.orbit_length + 4);
    oversampled_from = env.fe.seq;
  endtask

  virtual task run();
    int coefficients[5] = env.fe.coefficients;
    int drop = env.fe.drop;

    // lane skew 0: every word arrives in its nominal cycle
    foreach (env.fe.lanes[s]) env.fe.lanes[s].skew = 0;
    start_observer();
    configure();
    rounds_of("after reset");

    // reconfiguration: new coefficients and drop on every channel
    env.fe.coefficients = '{163, 376, 508, 185, -56};
    env.fe.drop = 8;
    program_channels();
    commit();
    run_crossings(knobs.orbit_length + 4);
    rounds_of("after a commit of new coefficients");

    // mid-run reset, then the first settings again
    env.fe.coefficients = coefficients;
    env.fe.drop = drop;
    configure();
    rounds_of("after a mid-run reset");

    end_test();
    evaluate();
    report();
  endtask

  virtual function void evaluate();
    int worst = -(1 << 30);
    int best = 1 << 30;
    int kind_worst[2] = '{-(1 << 30), -(1 << 30)};
    int kind_best[2] = '{1 << 30, 1 << 30};
    int spread_channels = 0;
    int offsets_differ = 0;
    int header_differ = 0;
    int header_t0 = -1;
    int missing = 0;
    string figure;
    bit met;
    for (int g = 0; g < channels; g++) begin
      int kind = partner(g);
      string role = "";
      if (kind) role = " (partner)";
      if (samples[g] == 0) begin
        missing++;
        continue;
      end
      $display(
          "%s channel %0d%s: ET %0d..%0d cycles, header %0d..%0d cycles, frame offset %0d..%0d crossings, %0d pulses",
          name, g, role, et_min[g], et_max[g], header_min[g], header_max[g], offset_min[g],
          offset_max[g], samples[g]);
      if (et_max[g] > worst) worst = et_max[g];
      if (et_min[g] < best) best = et_min[g];
      if (et_max[g] > kind_worst[kind]) kind_worst[kind] = et_max[g];
      if (et_min[g] < kind_best[kind]) kind_best[kind] = et_min[g];
      if (et_min[g] != et_max[g] || header_min[g] != header_max[g]) spread_channels++;
      if (offset_min[g] != offset_max[g] || offset_min[g] != offset_min[0]) offsets_differ++;
      if (header_t0 < 0) header_t0 = header_min[g] + g % 15;
      if (header_min[g] + g % 15 != header_t0 || header_max[g] + g % 15 != header_t0)
        header_differ++;
    end
    $display(
        "%s summary: %0d rounds over %0d channels, ET %0d to %0d cycles after the input word, frame header %0d cycles after T0 of the peak crossing, ET in the frame %0d crossings after the peak crossing",
        name, rounds, channels, best, worst, header_t0, offset_min[0]);
    $display(
        "%s frames: header %0d cycles after T0 expected, %0d normal, %0d oversampled and %0d other valid frames, %0d off",
        name, HEADER_CYCLES, header_frames[0], header_frames[1], header_frames[2], header_misses);
    if (oversampled) begin
      figure = $sformatf(
          "%0d cycles at most (primaries %0d to %0d, partners %0d to %0d by channel), ",
          worst,
          kind_best[0],
          kind_worst[0],
          kind_best[1],
          kind_worst[1]
      );
      figure = {
        figure,
        $sformatf(
            "every ET and time word in the frame of its own crossing %0d cycles after T0", header_t0
        )
      };
    end else begin
      figure = $sformatf("%0d cycles at most (%0d to %0d by channel), ", worst, best, worst);
      figure = {
        figure,
        $sformatf("every ET in the frame of its own crossing %0d cycles after T0", header_t0)
      };
    end
    met = worst <= 120 && spread_channels == 0 && offsets_differ == 0 && header_differ == 0 &&
        round_errors == 0;
    target_line("PF-01", figure, "<= 120 cycles, identical for every channel", met);
    check_capture();
    if (failure != "") return;
    if (round_errors != 0)
      failure = $sformatf(
          "%0d channel rounds without exactly one nonzero frame slot", round_errors
      );
    else if (missing != 0) failure = $sformatf("%0d channels never measured", missing);
    else if (worst > 120) failure = $sformatf("latency of %0d cycles exceeds 120", worst);
    else if (spread_channels != 0)
      failure = $sformatf(
          "%0d channels change latency across rounds, resets or commits", spread_channels
      );
    else if (offsets_differ != 0)
      failure = $sformatf("%0d channels leave in a different frame", offsets_differ);
    else if (header_differ != 0)
      failure = $sformatf("%0d channels see their header at another time", header_differ);
    else if (spec_misses != 0)
      failure = $sformatf("%0d slots off the fixed latency of the interface", spec_misses);
    else if (header_misses != 0)
      failure = $sformatf("%0d valid frame headers off T0 + %0d", header_misses, HEADER_CYCLES);
    else if (time_field_errors != 0)
      failure = $sformatf("%0d partner slots that are not time fields", time_field_errors);
    else if (header_frames[0] == 0 || oversampled && header_frames[1] == 0)
      failure = $sformatf(
          "header timing not seen in both modes: %0d normal and %0d oversampled frames",
          header_frames[0],
          header_frames[1]
      );
  endfunction
endclass

// PF-02: readout at the target load with 20 % backpressure. The compressed runs send the same
// events compressed, and the incompressible one draws every raw code at random and has no busy
// target.
class eb_test_throughput extends eb_target_test;
  longint        run_start_seq;
  longint        accepts;
  bit     [31:0] sticky;
  bit     [31:0] event_count;
  int            tready_per_cent = 80;
  int            accept_mean     = 40;
  bit            compress;
  bit            incompressible;

  function new(eb_env env, string name = "throughput");
    super.new(env, name);
    compress = name != "throughput";
    incompressible = name == "throughput_incompressible";
    crossings = knobs.num_slices == 4 ? 100000 : 20000;
    if (incompressible) crossings = knobs.num_slices == 4 ? 20000 : 5000;
    void'($value$plusargs("CROSSINGS=%d", crossings));
    void'($value$plusargs("TARGET_TREADY=%d", tready_per_cent));
    void'($value$plusargs("TARGET_ACCEPT_MEAN=%d", accept_mean));
    busy_count_from_fall = 1;
    min_events = 1;
  endfunction

  virtual task body();
    bit [31:0] value;
    int waited = 0;
    full_event_beats = compress ? 0 : event_beats(5);

    env.write(REG_READOUT_CONFIG, 32'd5 | (32'd2 << 4) | (32'd80 << 8) | (32'(compress) << 17));
    commit();
    run_crossings(knobs.orbit_length + 2);
    while (busy_fall_seq < 0 && waited < 400) begin
      run_crossings(1);
      waited++;
    end
    if (busy_fall_seq < 0) fail("busy never fell after reset");

    // accepts never wait for busy
    knobs.pulse_per_mille = 5;
    knobs.pulse_saturated_per_mille = 20;
    knobs.tready_per_cent = tready_per_cent;
    knobs.accept_mean = accept_mean;
    knobs.accept_min = 3;
    knobs.ecr_per_mille = 0;
    knobs.random_codes = incompressible;
    wait_crossing_start();
    run_start_seq = env.fe.next_seq();
    env.events.keep_events = 1;
    decode_events = 1;
    accepts_sent = 0;
    knobs.accepts_on = 1;
    run_crossings(crossings);
    knobs.accepts_on = 0;
    busy_counting = 0;
    knobs.pulse_per_mille = 0;
    knobs.random_codes = 0;
    accepts = accepts_sent;
    run_crossings(2);

    end_test();
    env.read(REG_STICKY, sticky);
    env.read(REG_OVERFLOW_COUNT, value);
    env.read(REG_DATA_LOST_COUNT, value);
    env.read(REG_EVENT_COUNT, event_count);
  endtask

  virtual function void evaluate();
    longint events = events_decoded;
    longint flagged;
    real    busy_fraction;
    string  figure;
    bit     met;
    busy_fraction = counted_crossings == 0 ? 1.0 : real'(busy_crossings) / real'(counted_crossings);
    $display(
        "throughput: %0d crossings of accepts, mean spacing %0d crossings, window 5, pre-samples 2, latency 80, %0d %% TREADY, %0d accepts sent, %0d events received (%0d beats with records), %0d overflow, %0d data lost, %0d accept lost, %0d empty, %0d number gaps, %0d length errors",
        crossings, accept_mean, tready_per_cent, accepts, events, full_event_beats, events_overflow,
        events_data_lost, events_accept_lost, events_empty, event_number_gaps, event_length_errors);
    $display(
        "throughput: busy in %0d of %0d crossings (%s), counted from the crossing after busy first fell (seq %0d) to the end of the accepts, which started in seq %0d; EVENT_COUNT %0d, STICKY %08x",
        busy_crossings, counted_crossings, percent(busy_crossings, counted_crossings),
        busy_fall_seq, run_start_seq, event_count, sticky);
    flagged = events_overflow + events_data_lost + events_accept_lost;
    figure = $sformatf("%0d of %0d accepts out as events, %0d of them flagged, ", events, accepts,
                       flagged);
    figure = {
      figure,
      $sformatf(
          "busy in %s of %0d crossings",
          percent(
              busy_crossings, counted_crossings
          ),
          counted_crossings
      )
    };
    if (compress) begin
      longint sent = env.sb.stat(STAT_COMP_BEATS);
      longint plain = env.sb.stat(STAT_COMP_PLAIN_BEATS);
      $display(
          "%s: %0d compressed events, %0d records in %0d bits, %0d record beats sent against %0d uncompressed, ratio %0.3f, %0d verbatim records",
          name, env.sb.stat(STAT_COMP_EVENTS), env.sb.stat(STAT_COMP_RECORDS), env.sb.stat(
          STAT_COMP_BITS), sent, plain, plain == 0 ? 0.0 : real'(sent) / real'(plain), env.sb.stat(
          STAT_COMP_VERBATIM));
      if (record_events != 0)
        $display(
            "%s: events with records average %0.1f beats in %0.1f cycles from first to last beat",
            name,
            real'(record_event_beats) / real'(record_events),
            real'(record_event_cycles) / real'(record_events)
        );
      if (env.sb.stat(STAT_COMP_EVENTS) == 0 && failure == "")
        failure = "no compressed event with records compared";
    end
    met = events == accepts && flagged == 0 && event_number_gaps == 0 && busy_fraction < 0.01;
    if (incompressible)
      $display(
          "%s: busy in %s of crossings, no target", name, percent(busy_crossings, counted_crossings)
      );
    else target_line("PF-02", figure, "no accept lost, busy under 1 %", met);
    check_capture();
    if (failure != "") return;
    if (events != accepts)
      failure = $sformatf("%0d accepts sent, %0d events received", accepts, events);
    else if (flagged != 0)
      failure = $sformatf(
          "events with overflow %0d, data lost %0d, accept lost %0d",
          events_overflow,
          events_data_lost,
          events_accept_lost
      );
    else if (event_number_gaps + event_length_errors != 0)
      failure = $sformatf(
          "%0d event number gaps, %0d length errors", event_number_gaps, event_length_errors
      );
    else if (busy_fraction >= 0.01 && !incompressible)
      failure = $sformatf("busy in %s of crossings", percent(busy_crossings, counted_crossings));
    else if (sticky[4:2] != 0)
      failure = $sformatf("STICKY reads %08x: accept overflow, accept lost or data lost", sticky);
    else if (event_count != 32'(accepts))
      failure = $sformatf("EVENT_COUNT %0d after %0d accepts", event_count, accepts);
  endfunction
endclass

// PF-03 and PF-04: isolated CR-RC^2 pulses on every channel, scored against the right crossing.
// In oversampled mode the pulses go to the primary channels only.
class eb_test_efficiency extends eb_target_test;
  localparam int FULL_SCALE = 16383;
  localparam int NOISE_SIGMA = 2;
  localparam bit [15:0] REG_INPUT_MODE = 16'h008C;

  bit             saturated;
  bit             oversampled;
  string          settings_file               = "dv/tests/cases/bcid_settings.txt";
  int             settings[string];
  int             saturation;
  int             spacing;
  int             population_size  [  2];
  int             population_left  [  2];
  string          population_name  [  2];
  longint         next_slot        [240];
  eb_target_pulse pending          [240] [$];
  longint         identified       [240] [$];
  eb_target_pulse scored           [  $];
  longint         stray_ids;
  int             misses_listed               = 40;

  function new(eb_env env, string name);
    super.new(env, name);
    saturated = name == "efficiency_sat" || name == "efficiency_os_sat";
    oversampled = name == "efficiency_os_unsat" || name == "efficiency_os_sat";
    min_events = 1;
    spacing = saturated ? 20 : 16;
    if (saturated) begin
      population_size = '{20000, 10000};
      population_name = '{
          "PF-04 log-uniform 1.5 to 50 times saturation, tuned phase",
          "log-uniform 1.5 to 50 times saturation, random phase"
      };
    end else begin
      population_size = '{60000, 20000};
      population_name = '{
          "PF-03 uniform 10 sigma to saturation, random phase",
          "log-uniform 10 sigma to saturation, random phase"
      };
    end
    if (oversampled)
      foreach (population_name[i]) population_name[i] = {population_name[i], ", oversampled"};
    void'($value$plusargs("PULSES_MAIN=%d", population_size[0]));
    void'($value$plusargs("PULSES_EXTRA=%d", population_size[1]));
    void'($value$plusargs("BCID_SETTINGS=%s", settings_file));
    void'($value$plusargs("MISSES_LISTED=%d", misses_listed));
    population_left = population_size;
  endfunction

  function bit read_settings();
    string names[] = '{
        "a0",
        "a1",
        "a2",
        "a3",
        "a4",
        "drop",
        "peak_thr",
        "sat_code",
        "sat_low",
        "sat_high",
        "range_mid",
        "range_high",
        "veto",
        "decision_table",
        "pedestal",
        "sat_phase_ns",
        "sat_jitter_ns"
    };
    int fd;
    int value;
    string key;
    string line;
    fd = $fopen(settings_file, "r");
    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) if ($sscanf(line, "%s %d", key, value) == 2) settings[key] = value;
    $fclose(fd);
    foreach (names[i]) if (!settings.exists(names[i])) return 0;
    return 1;
  endfunction

  // Calibration is set to unity (offset 0, slope 256, no noise cut), so a crossing's tower ET
  // is nonzero exactly when it is identified.
  function void apply_settings();
    for (int tap = 0; tap < 5; tap++) env.fe.coefficients[tap] = settings[$sformatf("a%0d", tap)];
    env.fe.drop = settings["drop"];
    peak_threshold = settings["peak_thr"];
    range_mid = settings["range_mid"];
    range_high = settings["range_high"];
    sat_low = settings["sat_low"];
    sat_high = settings["sat_high"];
    cal_offset = 0;
    cal_slope = 256;
    noise_cut = 0;
    zs_threshold = 0;
    knobs.pedestal = settings["pedestal"];
    for (int s = 0; s < knobs.num_slices; s++) begin
      for (int c = 0; c < 15; c++) env.fe.lanes[s].pedestal[c] = knobs.pedestal;
    end
    knobs.noise_sigma = 256 * NOISE_SIGMA;
    saturation = FULL_SCALE - knobs.pedestal;
  endfunction

  function real uniform01();
    return real'($urandom()) / 4294967296.0;
  endfunction

  function int log_uniform(real low, real high);
    return int'($exp($ln(low) + uniform01() * ($ln(high) - $ln(low))));
  endfunction

  // next pulse of a channel, placed in its slot
  function void new_pulse(int g, longint slot);
    eb_target_pulse p = new;
    longint         steps = longint'(env.fe.steps_per_crossing);
    longint         peaking = longint'(40 * env.fe.steps_per_ns);
    int             pick = int'($urandom_range(0, population_left[0] + population_left[1] - 1));
    longint         t_max;
    longint         start;
    longint         start_slot;
    p.population = pick < population_left[0] ? 0 : 1;
    population_left[p.population]--;
    p.channel = g;
    p.slot = slot;

    if (saturated) p.amplitude = log_uniform(1.5 * saturation, 50.0 * saturation);
    else if (p.population == 0) p.amplitude = int'($urandom_range(10 * NOISE_SIGMA, saturation));
    else p.amplitude = log_uniform(10.0 * NOISE_SIGMA, real'(saturation));

    // Time of the maximum, in pulse-table steps. Random phases sit halfway between the points of
    // a grid of two steps that has a crossing boundary on it, so no pulse lands exactly on a
    // boundary: on a discrete grid that one point would carry a whole grid step of weight.
    if (saturated && p.population == 0) begin
      int jitter = settings["sat_jitter_ns"] * env.fe.steps_per_ns;
      p.phase_steps = settings["sat_phase_ns"] * env.fe.steps_per_ns +
          int'($urandom_range(0, 2 * jitter)) - jitter;
    end else if (steps % 2 == 0) begin
      p.phase_steps = int'(-steps / 2 + 1) + 2 * int'($urandom_range(0, 32'(steps / 2 - 1)));
    end else begin
      p.phase_steps = int'($urandom_range(0, 32'(steps - 1))) - int'(steps / 2);
    end
    t_max = (slot + 2) * steps + longint'(p.phase_steps);

    // right crossing: -12.5 ns <= t_max - t_n < 12.5 ns
    p.right = (2 * t_max + steps) / (2 * steps);
    p.phase_steps = int'(t_max - p.right * steps);
    p.window_low = slot - 2;
    p.window_high = slot + longint'(spacing) - 3;
    start = t_max - peaking;
    start_slot = start / steps;
    env.fe.add_pulse(g, start_slot, int'(start - start_slot * steps), p.amplitude);
    pending[g].push_back(p);
  endfunction

  function bit scored_channel(int g);
    return !oversampled || (g / 15) % 2 == 0;
  endfunction

  function void schedule();
    for (int g = 0; g < channels; g++) begin
      if (population_left[0] + population_left[1] == 0) return;
      if (!scored_channel(g)) continue;
      if (next_slot[g] <= env.fe.seq + 4) begin
        new_pulse(g, next_slot[g]);
        next_slot[g] += longint'(spacing);
      end
    end
  endfunction

  virtual function void frame_seen(longint seq);
    for (int g = 0; g < channels; g++) begin
      if (!scored_channel(g)) continue;
      if (tower_et[g] != 0) identified[g].push_back(seq);
      while (pending[g].size() != 0 && pending[g][0].window_high <= seq) begin
        score(pending[g].pop_front());
      end
    end
  endfunction

  // right when the pulse window holds exactly one identification, in the right crossing
  function void score(eb_target_pulse p);
    int g = p.channel;
    int count = 0;
    bit right = 0;
    p.assigned = "";
    while (identified[g].size() != 0 && identified[g][0] < p.window_low) begin
      void'(identified[g].pop_front());
      stray_ids++;
    end
    while (identified[g].size() != 0 && identified[g][0] <= p.window_high) begin
      longint s = identified[g].pop_front();
      count++;
      if (s == p.right) right = 1;
      p.assigned = {
        p.assigned,
        p.assigned == "" ? "" : ",",
        s >= p.right ? "+" : "",
        $sformatf("%0d", s - p.right)
      };
    end
    if (p.assigned == "") p.assigned = "none";
    p.good = count == 1 && right;
    scored.push_back(p);
  endfunction

  function bit pulses_pending();
    for (int g = 0; g < channels; g++) if (pending[g].size() != 0) return 1;
    return 0;
  endfunction

  virtual task run();
    int waited = 0;
    if (!read_settings()) begin
      fail($sformatf("identification settings not readable from %s", settings_file));
      return;
    end
    apply_settings();
    start_observer();
    env.fe.oversampled = oversampled;
    env.reset(6);
    program_globals();
    env.write(REG_VETO, 32'(settings["veto"]));
    env.write(REG_SAT_CODE, 32'(settings["sat_code"]));
    env.write(REG_DECISION_TABLE, 32'(settings["decision_table"]));
    program_channels();
    if (oversampled) env.write(REG_INPUT_MODE, 1);
    commit();
    synchronize();
    wait_lock();
    if (oversampled) require_mode(this);
    run_crossings(knobs.orbit_length + 4);
    check_stop();

    foreach (next_slot[g]) next_slot[g] = env.fe.seq + 8 + longint'($urandom_range(0, spacing - 1));
    knobs.accepts_on  = 1;
    knobs.accept_mean = 400;
    while (population_left[0] + population_left[1] != 0) begin
      schedule();
      env.wait_cycles(15);
      check_stop();
    end
    while (pulses_pending() && waited < spacing + 40) begin
      run_crossings(1);
      waited++;
    end
    knobs.accepts_on = 0;

    end_test();
    evaluate();
    report();
  endtask

  function real amplitude_unit(int amplitude);
    return saturated ? real'(amplitude) / saturation : real'(amplitude) / NOISE_SIGMA;
  endfunction

  function void print_bins(int population);
    string unit = saturated ? "times saturation" : "sigma";
    string rate;
    real edges[10];
    int bin_count;
    if (saturated) begin
      edges[0:6] = '{1.5, 2.0, 3.0, 5.0, 10.0, 20.0, 50.0};
      bin_count  = 6;
    end else begin
      edges = '{10.0, 15.0, 20.0, 30.0, 50.0, 100.0, 300.0, 1000.0, 3000.0, 0.0};
      edges[9] = real'(saturation) / NOISE_SIGMA;
      bin_count = 9;
    end
    for (int b = 0; b < bin_count; b++) begin
      int total = 0;
      int good = 0;
      foreach (scored[i]) begin
        real a = amplitude_unit(scored[i].amplitude);
        if (scored[i].population != population || a < edges[b]) continue;
        if (b + 1 < bin_count ? a >= edges[b+1] : a > edges[b+1]) continue;
        total++;
        good += int'(scored[i].good);
      end
      rate = percent(good, total);
      $display("  %s %7.1f to %7.1f: %s (%0d of %0d)", unit, edges[b], edges[b+1], rate, good,
               total);
    end
  endfunction

  virtual function void evaluate();
    int    total[2] = '{0, 0};
    int    good[2] = '{0, 0};
    int    listed[2] = '{0, 0};
    real   efficiency;
    real   target = saturated ? 0.99 : 0.995;
    string id = saturated ? "PF-04" : "PF-03";
    string unit = saturated ? "times saturation" : "sigma";
    foreach (scored[i]) begin
      total[scored[i].population]++;
      good[scored[i].population] += int'(scored[i].good);
    end
    $display(
        "%s: %0d pulses scored, one every %0d crossings on each of %0d channels, pedestal %0d, noise sigma %0d counts, saturation at amplitude %0d, pulse table step %0.3f ns, %0d frames decoded, %0d identifications outside every pulse window",
        name, scored.size(), spacing, oversampled ? channels / 2 : channels, knobs.pedestal,
        NOISE_SIGMA, saturation, 1.0 / env.fe.steps_per_ns, frames_decoded, stray_ids);
    for (int population = 0; population < 2; population++) begin
      string rate = percent(good[population], total[population]);
      $display("%s: %s: %s (%0d of %0d)", name, population_name[population], rate,
               good[population], total[population]);
      print_bins(population);
    end
    for (int population = 0; population < 2; population++) begin
      int    limit = population == 0 ? 1 << 30 : misses_listed;
      int    misses = total[population] - good[population];
      string shown = misses > limit ? $sformatf(", the first %0d listed", limit) : "";
      if (misses == 0) continue;
      $display(
          "misses of %s: %0d%s (amplitude, phase of the maximum from the right crossing in ns, right crossing seq, identified crossings relative to it)",
          population_name[population], misses, shown);
      foreach (scored[i]) begin
        eb_target_pulse p = scored[i];
        if (p.population != population || p.good) continue;
        if (listed[population]++ >= limit) break;
        $display(
            "  miss channel %0d: amplitude %0d (%0.2f %s), phase %0.2f ns, expected %0d, assigned %s",
            p.channel, p.amplitude, amplitude_unit(p.amplitude), unit,
            real'(p.phase_steps) / env.fe.steps_per_ns, p.right, p.assigned);
      end
    end
    efficiency = total[0] == 0 ? 0.0 : real'(good[0]) / real'(total[0]);
    target_line(id, $sformatf("%s of %0d pulses", percent(good[0], total[0]), total[0]),
                saturated ? ">= 99 %" : ">= 99.5 %", efficiency >= target);
    check_capture();
    if (failure != "") return;
    if (total[0] != population_size[0] || total[1] != population_size[1])
      failure = $sformatf(
          "%0d and %0d pulses scored of %0d and %0d",
          total[0],
          total[1],
          population_size[0],
          population_size[1]
      );
    else if (efficiency < target)
      failure = $sformatf(
          "%s %s is below the %0.1f %% target", id, percent(good[0], total[0]), 100.0 * target
      );
  endfunction
endclass

// Cycles of AXI4-Lite accesses and of events at full TREADY
class eb_test_cycle_counts extends eb_target_test;
  int    checks_failed;
  int    write_fastest = 1 << 30;
  int    write_slowest;
  int    read_fastest = 1 << 30;
  int    read_slowest;
  int    holdoff_taken;
  int    holdoff_read;
  bit    holdoff_ok;
  bit    events_ok = 1;
  string event_figures;

  function new(eb_env env);
    super.new(env, "cycle_counts");
    min_events = 3;
  endfunction

  // edges from the first that samples VALID to the one that completes the response
  task timed_write(string what, bit [15:0] addr, bit [31:0] data, output int cycles,
                   output longint start, output longint handshake);
    eb_axil_txn t = env.axil.post_write(addr, data);
    start = -1;
    handshake = -1;
    while (!t.done) begin
      env.wait_cycles(1);
      if (start < 0 && env.axil_vif.awvalid === 1'b1 && env.axil_vif.wvalid === 1'b1)
        start = env.cycle;
      if (handshake < 0 && t.aw_done && t.w_done) handshake = env.cycle;
    end
    cycles = int'(t.done_cycle - start);
    if (cycles < write_fastest) write_fastest = cycles;
    if (cycles > write_slowest) write_slowest = cycles;
    $display(
        "cycle_counts: write %s (0x%04x): %0d cycles from AWVALID and WVALID to BVALID and BREADY, address and data taken after %0d",
        what, addr, cycles, int'(handshake - start));
  endtask

  task timed_read(string what, bit [15:0] addr, output int cycles);
    eb_axil_txn t = env.axil.post_read(addr);
    longint start = -1;
    while (!t.done) begin
      env.wait_cycles(1);
      if (start < 0 && env.axil_vif.arvalid === 1'b1) start = env.cycle;
    end
    cycles = int'(t.done_cycle - start);
    if (cycles < read_fastest) read_fastest = cycles;
    if (cycles > read_slowest) read_slowest = cycles;
    $display("cycle_counts: read %s (0x%04x): %0d cycles from ARVALID to RVALID and RREADY", what,
             addr, cycles);
  endtask

  // accept to first beat and first to last beat of the next event
  task timed_event(string what, int expected_beats);
    longint         accept_cycle;
    int             events_before = env.events.event_count;
    int             waited = 0;
    eb_event_record record;
    string          figure;
    env.events.keep_events = 1;
    accept();
    do env.wait_cycles(1); while (env.port.l1a_strobe !== 1'b1);
    accept_cycle = env.cycle;
    while (env.events.event_count == events_before && waited < 20000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.events.keep_events = 0;
    if (env.events.events.size() == 0) begin
      checks_failed++;
      events_ok = 0;
      $display("cycle_counts: %s: no event", what);
      return;
    end
    record = env.events.events.pop_front();
    figure = $sformatf(
        "%0d beats in %0d cycles",
        record.beats.size(),
        int'(record.last_cycle - record.first_cycle) + 1
    );
    event_figures = {event_figures, event_figures == "" ? "" : ", ", figure};
    $display(
        "cycle_counts: %s: %0d beats, first beat %0d cycles after the accept, last beat %0d cycles after the first, %0d cycles without a beat between them",
        what, record.beats.size(), int'(record.first_cycle - accept_cycle),
        int'(record.last_cycle - record.first_cycle),
        int'(record.last_cycle - record.first_cycle + 1) - record.beats.size());
    if (record.beats.size() != expected_beats) begin
      checks_failed++;
      events_ok = 0;
      $display("cycle_counts: %s: %0d beats, %0d by the event format", what, record.beats.size(),
               expected_beats);
    end
  endtask

  virtual task body();
    int     cycles;
    int     read_holdoff;
    longint start;
    longint handshake;
    longint boundary;
    knobs.axil_stagger = 0;
    knobs.bready_per_cent = 100;
    knobs.rready_per_cent = 100;
    knobs.tready_per_cent = 100;

    // plain accesses, the only ones that count for the fastest and slowest
    timed_write("IRQ_ENABLE, live", REG_IRQ_ENABLE, 32'h0, cycles, start, handshake);
    timed_write("VETO, shadow", REG_VETO, 32'd2, cycles, start, handshake);
    timed_write("COEF01 of the last channel", channel_address(channels - 1, WORD_COEF01), coef01(),
                cycles, start, handshake);
    timed_read("ID", REG_ID, cycles);
    timed_read("STATUS", REG_STATUS, cycles);
    timed_read("COEF01 of the last channel", channel_address(channels - 1, WORD_COEF01), cycles);
    timed_read("BUNCH_PATTERN word 5", REG_BUNCH_PATTERN + 16'd20, cycles);
    timed_read("RATE of channel 0", REG_RATE, cycles);

    // A shadow write whose VALID rises at T0(B) waits out the hold-off, T0(B) to T0(B) + 127.
    // A read at the same time is not held off.
    commit();
    env.wait_front_end(0, 0);
    boundary = env.cycle + 1;
    begin
      int write_fastest_plain = write_fastest;
      int write_slowest_plain = write_slowest;
      int read_fastest_plain = read_fastest;
      int read_slowest_plain = read_slowest;
      fork
        timed_write("VETO in the commit hold-off", REG_VETO, 32'd2, cycles, start, handshake);
        timed_read("ID in the commit hold-off", REG_ID, read_holdoff);
      join
      write_fastest = write_fastest_plain;
      write_slowest = write_slowest_plain;
      read_fastest  = read_fastest_plain;
      read_slowest  = read_slowest_plain;
    end
    holdoff_taken = int'(handshake - boundary);
    holdoff_read = read_holdoff;
    holdoff_ok = handshake >= boundary + 128 && read_holdoff < 128;
    $display(
        "cycle_counts: in the hold-off the write was taken %0d cycles after T0 of the boundary",
        holdoff_taken);
    if (handshake < boundary + 128) begin
      checks_failed++;
      $display("cycle_counts: the write was taken inside the hold-off");
    end
    if (read_holdoff >= 128) begin
      checks_failed++;
      $display("cycle_counts: the read waited for the hold-off");
    end
    run_crossings(10);

    // events at 100 % TREADY: the default window 5, then the largest, 7
    timed_event("event with records, window 5", event_beats(5));
    env.write(REG_READOUT_CONFIG, 32'd7 | (32'd3 << 4) | (32'd40 << 8));
    commit();
    run_crossings(knobs.orbit_length + 4);
    timed_event("event with records, window 7", event_beats(7));

    // an accept in the first cycle after reset finds no written rows, so its event is empty
    env.reset_edges = 4;
    env.wait_cycles(2);
    timed_event("empty event (data lost after reset)", 3);
    run_crossings(10);
  endtask

  virtual function void evaluate();
    $display("cycle_counts: %0d checks failed", checks_failed);
    target_line("FN-RG-01", $sformatf(
                "write %0d to %0d cycles, read %0d to %0d cycles, in the hold-off the write taken at T0(B) + %0d and a read in %0d cycles",
                write_fastest,
                write_slowest,
                read_fastest,
                read_slowest,
                holdoff_taken,
                holdoff_read
                ), "shadow writes held off to T0(B) + 128, reads not held off", holdoff_ok);
    target_line("FN-RO-01", $sformatf("at 100 %% TREADY %s", event_figures),
                "beat counts of the event format", events_ok);
    check_capture();
    if (failure == "" && checks_failed != 0)
      failure = $sformatf("%0d cycle-count checks failed", checks_failed);
  endfunction
endclass

// PF-03 on a baseline that follows the bunch trains: learning on every channel, then the pulses
// with the correction applied, and the same pulses an exact number of orbits later without it
class eb_test_efficiency_bunch extends eb_test_efficiency;
  int             learn_k                  = 3;
  int             installs_read            = -1;
  eb_target_pulse corrected_pass[  $];
  eb_target_pulse replay        [240] [$];

  function new(eb_env env);
    super.new(env, "efficiency_bunch");
    population_size = '{60000, 0};
    population_name = '{
        "PF-03 uniform 10 sigma to saturation, random phase, train baseline",
        "unused"
    };
    void'($value$plusargs("PULSES_MAIN=%d", population_size[0]));
    void'($value$plusargs("LEARN_K=%d", learn_k));
    population_left = population_size;
    knobs.orbit_length = 40;
    env.fe.orbit_length = 40;
  endfunction

  // Pile-up of 16 counts at the end of a train (about 74 after the filter) and an undershoot
  // of 3 in the gaps, scaled from 40 to 160 % by channel
  function void train_baseline();
    knobs.train_on = 1;
    knobs.train_start = 3;
    knobs.train_length = 10;
    knobs.train_gap = 6;
    knobs.train_peak = 16;
    knobs.train_floor = -3;
    env.fe.train_changed();
  endfunction

  task write_all_apply(bit apply);
    eb_axil_txn t;
    for (int g = 0; g < channels; g++)
      t = env.axil.post_write(channel_address(g, WORD_BUNCH), 32'(apply));
    while (!t.done) env.wait_cycles(1);
  endtask

  task boundary();
    env.wait_front_end(0, 0);
    env.wait_cycles(1);
    check_stop();
  endtask

  // Every channel learned once with k orbits a gate. The last install ends 2^k * channels + 1
  // orbits after the first gate starts, and learning stops in the gate that follows it.
  task learn_every_channel();
    bit [31:0] value;
    env.wait_front_end(knobs.orbit_length / 2, 0);
    for (int w = 0; w < 8; w++) env.write(REG_LEARN_MASK + 16'(4 * w), 32'hFFFF_FFFF);
    env.write(REG_LEARN_CONFIG, 32'h1 | (32'(learn_k) << 8));
    boundary();
    repeat ((1 << learn_k) * channels + 1) boundary();
    env.wait_front_end(knobs.orbit_length / 2, 0);
    env.write(REG_LEARN_CONFIG, 32'(learn_k) << 8);
    boundary();
    env.wait_front_end(8, 0);
    env.read(REG_INSTALL_COUNT, value);
    if (env.sb.last_response == 0 && (env.sb.last_mask & 32'hFFFF_FFFF) == 32'hFFFF_FFFF)
      installs_read = int'(value);
    env.read(channel_address(0, WORD_BUNCH), value);
    env.read(channel_address(channels - 1, WORD_BUNCH), value);
    $display("%s: INSTALL_COUNT %0d after learning %0d channels with k = %0d", name, installs_read,
             channels, learn_k);
  endtask

  function void replay_pulse(eb_target_pulse original, longint shift);
    eb_target_pulse p = new;
    longint         steps = longint'(env.fe.steps_per_crossing);
    longint         peaking = longint'(40 * env.fe.steps_per_ns);
    longint         t_max = (original.right + shift) * steps + longint'(original.phase_steps);
    longint         start = t_max - peaking;
    longint         start_slot = start / steps;
    p.channel = original.channel;
    p.population = original.population;
    p.amplitude = original.amplitude;
    p.phase_steps = original.phase_steps;
    p.right = original.right + shift;
    p.slot = original.slot + shift;
    p.window_low = p.slot - 2;
    p.window_high = p.slot + longint'(spacing) - 3;
    env.fe.add_pulse(p.channel, start_slot, int'(start - start_slot * steps), p.amplitude);
    pending[p.channel].push_back(p);
  endfunction

  task finish_pass();
    int waited = 0;
    while (pulses_pending() && waited < spacing + 40) begin
      run_crossings(1);
      waited++;
    end
  endtask

  virtual task run();
    longint first_slot;
    longint shift;
    bit     left;
    if (!read_settings()) begin
      fail($sformatf("identification settings not readable from %s", settings_file));
      return;
    end
    apply_settings();
    train_baseline();
    start_observer();
    env.reset(6);
    program_globals();
    env.write(REG_VETO, 32'(settings["veto"]));
    env.write(REG_SAT_CODE, 32'(settings["sat_code"]));
    env.write(REG_DECISION_TABLE, 32'(settings["decision_table"]));
    program_channels();
    write_all_apply(1);
    commit();
    synchronize();
    wait_lock();
    run_crossings(knobs.orbit_length + 4);
    check_stop();
    learn_every_channel();

    // with the correction
    knobs.accepts_on  = 1;
    knobs.accept_mean = 400;
    foreach (next_slot[g]) next_slot[g] = env.fe.seq + 8 + longint'($urandom_range(0, spacing - 1));
    first_slot = env.fe.seq + 8;
    while (population_left[0] + population_left[1] != 0) begin
      schedule();
      env.wait_cycles(15);
      check_stop();
    end
    finish_pass();
    foreach (scored[i]) begin
      corrected_pass.push_back(scored[i]);
      replay[scored[i].channel].push_back(scored[i]);
    end
    scored.delete();

    // without it, the same pulses at the same crossing numbers
    knobs.accepts_on = 0;
    write_all_apply(0);
    commit();
    boundary();
    run_crossings(4);
    shift = (env.fe.seq + 8 - first_slot + knobs.orbit_length - 1) / knobs.orbit_length *
        knobs.orbit_length;
    knobs.accepts_on = 1;
    do begin
      left = 0;
      for (int g = 0; g < channels; g++) begin
        while (replay[g].size() != 0 && replay[g][0].slot + shift <= env.fe.seq + 4)
        replay_pulse(replay[g].pop_front(), shift);
        if (replay[g].size() != 0) left = 1;
      end
      env.wait_cycles(15);
      check_stop();
    end while (left);
    finish_pass();
    knobs.accepts_on = 0;

    end_test();
    evaluate();
    report();
  endtask

  virtual function void evaluate();
    int good[2] = '{0, 0};
    int total[2] = '{0, 0};
    int listed;
    real efficiency;
    foreach (corrected_pass[i]) begin
      total[0]++;
      good[0] += int'(corrected_pass[i].good);
    end
    foreach (scored[i]) begin
      total[1]++;
      good[1] += int'(scored[i].good);
    end
    $display(
        "%s: %0d and %0d pulses scored, one every %0d crossings on each of %0d channels, orbit %0d crossings, k = %0d, %0d frames decoded, %0d identifications outside every pulse window",
        name, total[0], total[1], spacing, channels, knobs.orbit_length, learn_k, frames_decoded,
        stray_ids);
    $display("%s: %s, correction applied: %s (%0d of %0d)", name, population_name[0], percent(
             good[0], total[0]), good[0], total[0]);
    $display("%s: %s, no correction: %s (%0d of %0d)", name, population_name[0], percent(
             good[1], total[1]), good[1], total[1]);
    foreach (corrected_pass[i]) begin
      eb_target_pulse p = corrected_pass[i];
      if (p.good) continue;
      if (listed++ >= misses_listed) break;
      $display(
          "  miss channel %0d: amplitude %0d (%0.2f sigma), phase %0.2f ns, expected %0d, assigned %s",
          p.channel, p.amplitude, amplitude_unit(p.amplitude),
          real'(p.phase_steps) / env.fe.steps_per_ns, p.right, p.assigned);
    end
    efficiency = total[0] == 0 ? 0.0 : real'(good[0]) / real'(total[0]);
    target_line("PF-03", $sformatf(
                "%s of %0d pulses with the correction applied (%s without it)",
                percent(
                    good[0], total[0]
                ),
                total[0],
                percent(
                    good[1], total[1]
                )
                ), ">= 99.5 %", efficiency >= 0.995);
    check_capture();
    if (failure != "") return;
    if (installs_read < channels)
      failure = $sformatf("INSTALL_COUNT %0d after learning %0d channels", installs_read, channels);
    else if (total[0] != population_size[0] || total[1] != total[0])
      failure = $sformatf(
          "%0d and %0d pulses scored of %0d", total[0], total[1], population_size[0]
      );
    else if (efficiency < 0.995)
      failure = $sformatf(
          "PF-03 with the correction %s is below the 99.5 %% target", percent(good[0], total[0])
      );
  endfunction
endclass

// PF-03 and PF-04 with four coefficient sets in use across the bunch trains. A pulse is scored
// against the crossing nearest its maximum when the crossings from two before to two after that
// one share a set, since the peak tests of the crossing and its neighbours then read one filter.
// Otherwise the peak test compares outputs of two filters whose decision windows no longer meet
// at the crossing boundary, and the right crossing is the one that a noise-free copy of the
// reference model identifies with the sets of its crossings.
class eb_set_score;
  longint nearest;
  bit    time_good;
  bit    clean_good;
  bit    model_good;
  bit    defined;
  bit    multiple;
  bit    near_change;
  int    right_set;
  string sets;
  string clean;
endclass

class eb_test_efficiency_sets extends eb_test_efficiency;
  // set 0 comes from the settings file, sets 1 to 3 from dv/scripts/sets_study.py
  int set_coefficients[4][5] = '{
      '{163, 376, 508, 185, -56},
      '{206, 378, 476, 200, 0},
      '{0, 335, 511, 112, 0},
      '{-100, 322, 511, 75, -57}
  };
  int limits[3] = '{5, 11, 17};
  int train_length = 26;
  int train_gap = 6;
  int same_sets;
  eb_set_tracker tracker;
  eb_clean_model clean;
  eb_set_score info[$];
  longint unknown_windows;
  longint unknown_sets;

  function new(eb_env env, string name);
    super.new(env, name);
    saturated = name == "efficiency_sets_sat";
    spacing   = saturated ? 20 : 16;
    if (saturated) begin
      population_size = '{20000, 10000};
      population_name = '{
          "PF-04 log-uniform 1.5 to 50 times saturation, tuned phase, four sets",
          "log-uniform 1.5 to 50 times saturation, random phase, four sets"
      };
    end else begin
      population_size = '{60000, 20000};
      population_name = '{
          "PF-03 uniform 10 sigma to saturation, random phase, four sets",
          "log-uniform 10 sigma to saturation, random phase, four sets"
      };
    end
    void'($value$plusargs("PULSES_MAIN=%d", population_size[0]));
    void'($value$plusargs("PULSES_EXTRA=%d", population_size[1]));
    // every set with the coefficients of set 0, which checks the scoring against a single filter
    void'($value$plusargs("SETS_SAME=%d", same_sets));
    population_left = population_size;
    knobs.orbit_length = 64;
    env.fe.orbit_length = 64;
    tracker = new(env);
    clean = new(env);
  endfunction

  function bit [31:0] pattern_word(int w);
    bit [31:0] word = '0;
    for (int b = 0; b < 32; b++) begin
      int x = 32 * w + b;
      if (x < knobs.orbit_length) word[b] = x % (train_length + train_gap) >= train_length;
    end
    return word;
  endfunction

  // Set coefficients of every channel, trains in the bunch pattern, and limits that give every
  // set a part of each train
  task program_sets();
    eb_axil_txn t;
    bit [31:0] word;
    for (int tap = 0; tap < 5; tap++) set_coefficients[0][tap] = settings[$sformatf("a%0d", tap)];
    if (same_sets) for (int k = 1; k < 4; k++) set_coefficients[k] = set_coefficients[0];
    for (int g = 0; g < channels; g++) begin
      for (int k = 1; k < 4; k++) begin
        void'(env.axil.post_write(
            set_address(
                g, k, SET_WORD_COEF01
            ),
            32'(set_coefficients[k][0] & 'h3FF) | (32'(set_coefficients[k][1] & 'h3FF) << 16)
        ));
        void'(env.axil.post_write(
            set_address(
                g, k, SET_WORD_COEF23
            ),
            32'(set_coefficients[k][2] & 'h3FF) | (32'(set_coefficients[k][3] & 'h3FF) << 16)
        ));
        t = env.axil.post_write(set_address(g, k, SET_WORD_COEF4),
                                32'(set_coefficients[k][4] & 'h3FF));
      end
    end
    while (!t.done) env.wait_cycles(1);
    for (int w = 0; w * 32 < knobs.orbit_length; w++) begin
      word = pattern_word(w);
      env.write(REG_BUNCH_PATTERN + 16'(4 * w), word);
      tracker.pattern_written(w, word);
    end
    word = limits_word(limits[0], limits[1], limits[2]);
    env.write(REG_SET_LIMITS, word);
    tracker.limits_written(word);
    $display(
        "%s: orbit %0d crossings, trains of %0d crossings with gaps of %0d, limits %0d %0d %0d",
        name, knobs.orbit_length, train_length, train_gap, limits[0], limits[1], limits[2]);
    for (int k = 0; k < 4; k++)
      $display(
          "%s: set %0d coefficients %0d %0d %0d %0d %0d, drop %0d",
          name,
          k,
          set_coefficients[k][0],
          set_coefficients[k][1],
          set_coefficients[k][2],
          set_coefficients[k][3],
          set_coefficients[k][4],
          env.fe.drop
      );
  endtask

  virtual function void frame_seen(longint seq);
    for (int g = 0; g < channels; g++) begin
      if (tower_et[g] != 0) identified[g].push_back(seq);
      while (pending[g].size() != 0 && pending[g][0].window_high <= seq) begin
        score_sets(pending[g].pop_front());
      end
    end
  endfunction

  // Right when the window holds exactly one identification, in the crossing nearest the maximum
  // or, next to a set change, in the one crossing that the noise-free model identifies
  function void score_sets(eb_target_pulse p);
    int          g = p.channel;
    int          count = 0;
    longint      nearest = p.right;
    longint      clean_ids         [$];
    longint      ids               [$];
    eb_set_score s = new;
    s.nearest = nearest;
    for (longint x = p.window_low; x <= p.window_high; x++) begin
      int id = clean.identified(x, g);
      if (id < 0) unknown_windows++;
      else if (id == 1) clean_ids.push_back(x);
    end
    s.clean = "";
    foreach (clean_ids[i]) s.clean = {s.clean, i == 0 ? "" : ",", $sformatf("%0d", clean_ids[i])};
    if (s.clean == "") s.clean = "none";
    s.defined = clean_ids.size() == 1;
    s.multiple = clean_ids.size() > 1;
    s.near_change = tracker.set_change_near(nearest, s.sets);
    s.right_set = tracker.set_of(nearest);
    for (int i = 0; i < s.sets.len(); i++) if (s.sets[i] == "?") unknown_sets++;

    while (identified[g].size() != 0 && identified[g][0] < p.window_low) begin
      void'(identified[g].pop_front());
      stray_ids++;
    end
    while (identified[g].size() != 0 && identified[g][0] <= p.window_high) begin
      ids.push_back(identified[g].pop_front());
    end
    count = ids.size();
    s.time_good = count == 1 && ids[0] == nearest;
    s.clean_good = s.defined && count == 1 && ids[0] == clean_ids[0];
    p.good = s.near_change ? s.clean_good : s.time_good;
    if (s.near_change && clean_ids.size() != 0) p.right = clean_ids[0];

    // the reference model on the noisy input, which the block must match bit for bit
    begin
      int model_count = 0;
      bit model_hit = 0;
      for (longint x = p.window_low; x <= p.window_high; x++) begin
        int word = eb_model_result(env.sb.model, x, g);
        if (word >= 0 && word[10]) begin
          model_count++;
          if (x == p.right) model_hit = 1;
        end
      end
      s.model_good = (s.defined || !s.near_change) && model_count == 1 && model_hit;
    end

    p.assigned = "";
    foreach (ids[i]) begin
      string offset = $sformatf("%s%0d", ids[i] >= p.right ? "+" : "", ids[i] - p.right);
      p.assigned = {p.assigned, i == 0 ? "" : ",", offset};
    end
    if (p.assigned == "") p.assigned = "none";
    scored.push_back(p);
    info.push_back(s);
  endfunction

  virtual task run();
    int waited = 0;
    if (!read_settings()) begin
      fail($sformatf("identification settings not readable from %s", settings_file));
      return;
    end
    apply_settings();
    start_observer();
    tracker.start();
    clean.start();
    env.reset(6);
    program_globals();
    env.write(REG_VETO, 32'(settings["veto"]));
    env.write(REG_SAT_CODE, 32'(settings["sat_code"]));
    env.write(REG_DECISION_TABLE, 32'(settings["decision_table"]));
    program_channels();
    program_sets();
    commit();
    synchronize();
    wait_lock();
    run_crossings(knobs.orbit_length + 4);
    check_stop();

    foreach (next_slot[g]) next_slot[g] = env.fe.seq + 8 + longint'($urandom_range(0, spacing - 1));
    knobs.accepts_on  = 1;
    knobs.accept_mean = 400;
    while (population_left[0] + population_left[1] != 0) begin
      schedule();
      env.wait_cycles(15);
      check_stop();
    end
    while (pulses_pending() && waited < spacing + 40) begin
      run_crossings(1);
      waited++;
    end
    knobs.accepts_on = 0;

    end_test();
    evaluate();
    report();
  endtask

  // Share of the pulses of a bin that one measure scores right. Bins: every pulse, next to a set
  // change or away from them, by the set of the nearest crossing, or away from set changes in one
  // set. Measures: the scoring of the test, against the nearest crossing alone, against the
  // noise-free model alone, and the reference model on the noisy input.
  function string share(int population, string bin, int value, string measure = "scored");
    int total = 0;
    int good = 0;
    foreach (scored[i]) begin
      bit in_bin;
      if (scored[i].population != population) continue;
      case (bin)
        "near": in_bin = info[i].near_change == value;
        "set": in_bin = info[i].right_set == value;
        "set away": in_bin = info[i].right_set == value && !info[i].near_change;
        default: in_bin = 1;
      endcase
      if (!in_bin) continue;
      total++;
      case (measure)
        "nearest": good += int'(info[i].time_good);
        "noise-free": good += int'(info[i].clean_good);
        "model": good += int'(info[i].model_good);
        default: good += int'(scored[i].good);
      endcase
    end
    return $sformatf("%s (%0d of %0d)", percent(good, total), good, total);
  endfunction

  virtual function void evaluate();
    int    total[2] = '{0, 0};
    int    good[2] = '{0, 0};
    int    undefined[2] = '{0, 0};
    int    multiple[2] = '{0, 0};
    int    listed[2] = '{0, 0};
    int    by_set[4] = '{0, 0, 0, 0};
    int    near_total;
    real   efficiency;
    real   target = saturated ? 0.99 : 0.995;
    string id = saturated ? "PF-04" : "PF-03";
    string unit = saturated ? "times saturation" : "sigma";
    foreach (scored[i]) begin
      total[scored[i].population]++;
      good[scored[i].population] += int'(scored[i].good);
      if (info[i].near_change) begin
        undefined[scored[i].population] += int'(!info[i].defined && !info[i].multiple);
        multiple[scored[i].population] += int'(info[i].multiple);
      end
      if (info[i].right_set >= 0 && !info[i].near_change) by_set[info[i].right_set]++;
      near_total += int'(info[i].near_change);
    end
    $display(
        "%s: %0d pulses scored, one every %0d crossings on each of %0d channels, pedestal %0d, noise sigma %0d counts, saturation at amplitude %0d, %0d frames decoded, %0d identifications outside every pulse window, %0d writes mirrored to the noise-free model",
        name, scored.size(), spacing, channels, knobs.pedestal, NOISE_SIGMA, saturation,
        frames_decoded, stray_ids, clean.writes);
    $display(
        "%s: pulses away from set changes in set 0, 1, 2, 3: %0d, %0d, %0d, %0d; %0d pulses next to a set change",
        name, by_set[0], by_set[1], by_set[2], by_set[3], near_total);
    for (int population = 0; population < 2; population++) begin
      string rate = percent(good[population], total[population]);
      $display("%s: %s: %s (%0d of %0d)", name, population_name[population], rate,
               good[population], total[population]);
      print_bins(population);
      $display("  away from set changes, against the crossing nearest the maximum: %s", share(
               population, "near", 0));
      $display("  next to a set change, against the noise-free model: %s", share(population,
                                                                                 "near", 1));
      for (int k = 0; k < 4; k++)
      $display("  away from set changes in set %0d: %s", k, share(population, "set away", k));
      for (int k = 0; k < 4; k++)
      $display("  nearest crossing in set %0d: %s", k, share(population, "set", k));
      $display("  every pulse against the crossing nearest the maximum (printed only): %s", share(
               population, "all", 0, "nearest"));
      $display("  every pulse against the noise-free model (printed only): %s", share(
               population, "all", 0, "noise-free"));
      $display("  the reference model on the same noisy input (printed only): %s", share(
               population, "all", 0, "model"));
      $display(
          "  pulses next to a set change whose noise-free window holds no identification: %0d, more than one: %0d (misses, the first one is the expected crossing)",
          undefined[population], multiple[population]);
    end
    for (int population = 0; population < 2; population++) begin
      int    limit = population == 0 ? 1 << 30 : misses_listed;
      int    misses = total[population] - good[population];
      string shown = misses > limit ? $sformatf(", the first %0d listed", limit) : "";
      if (misses == 0) continue;
      $display(
          "misses of %s: %0d%s (amplitude, phase of the maximum from the nearest sampling instant in ns, expected crossing seq, assigned crossings relative to it, sets of the crossings from two before to two after the nearest one)",
          population_name[population], misses, shown);
      foreach (scored[i]) begin
        eb_target_pulse p = scored[i];
        if (p.population != population || p.good) continue;
        if (listed[population]++ >= limit) break;
        $display(
            "  miss channel %0d: amplitude %0d (%0.2f %s), phase %0.2f ns, expected %0d (noise-free %s, nearest %0d), assigned %s, sets %s%s",
            p.channel, p.amplitude, amplitude_unit(p.amplitude), unit,
            real'(p.phase_steps) / env.fe.steps_per_ns, p.right, info[i].clean, info[i].nearest,
            p.assigned, info[i].sets, info[i].near_change ? ", next to a set change" : "");
      end
    end
    efficiency = total[0] == 0 ? 0.0 : real'(good[0]) / real'(total[0]);
    target_line(id, $sformatf(
                "%s of %0d pulses with four sets (away from set changes %s, next to one %s)",
                percent(
                    good[0], total[0]
                ),
                total[0],
                share(
                    0, "near", 0
                ),
                share(
                    0, "near", 1
                )
                ), saturated ? ">= 99 %" : ">= 99.5 %", efficiency >= target);
    check_capture();
    if (failure != "") return;
    if (unknown_windows != 0)
      failure = $sformatf(
          "%0d crossings of pulse windows had no result in the noise-free model", unknown_windows
      );
    else if (unknown_sets != 0)
      failure = $sformatf("%0d crossings around pulses had no known set", unknown_sets);
    else if (tracker.verdict() != "") failure = tracker.verdict();
    else if (eb_model_stat(clean.model, STAT_WRITES) != env.sb.stat(STAT_WRITES))
      failure = $sformatf(
          "the noise-free model took %0d writes, the block %0d",
          eb_model_stat(
              clean.model, STAT_WRITES
          ),
          env.sb.stat(
              STAT_WRITES
          )
      );
    else if (clean.marker_errors != 0)
      failure = $sformatf(
          "the noise-free lanes lost step with the front end (%0d marker differences)",
          clean.marker_errors
      );
    else if (total[0] != population_size[0] || total[1] != population_size[1])
      failure = $sformatf(
          "%0d and %0d pulses scored of %0d and %0d",
          total[0],
          total[1],
          population_size[0],
          population_size[1]
      );
    else if (by_set[0] == 0 || by_set[1] == 0 || by_set[2] == 0 || by_set[3] == 0 || near_total == 0)
      failure = $sformatf(
          "pulses away from set changes by set %0d %0d %0d %0d and %0d next to one: not every set in use",
          by_set[0],
          by_set[1],
          by_set[2],
          by_set[3],
          near_total
      );
    else if (efficiency < target)
      failure = $sformatf(
          "%s %s is below the %0.1f %% target", id, percent(good[0], total[0]), 100.0 * target
      );
  endfunction
endclass

// Time of every timed crossing in oversampled mode against the true maximum of its pulse, by
// sixteenth of a crossing of true phase. No figure is required, so this only prints.
class eb_test_time_resolution extends eb_test_efficiency;
  localparam real UNIT_NS = 25.0 / 16.0;

  longint timed_words;
  longint timed_away;  // timed in a crossing of the window other than the right one
  longint unknown_words;
  longint not_time_words;
  longint bin_count[16];
  real    bin_sum  [16];
  real    bin_sum2 [16];

  function new(eb_env env);
    super.new(env, "time_resolution");
    oversampled = 1;
    population_size = '{20000, 0};
    population_name = '{"uniform 10 sigma to saturation, random phase, oversampled", "none"};
    void'($value$plusargs("PULSES_MAIN=%d", population_size[0]));
    population_left = population_size;
  endfunction

  // The right crossing is the one whose on-time instant is nearest the maximum, so its phase
  // falls in one of the 16 bins from -8 to +8 units.
  function void measure(eb_target_pulse p);
    longint steps = longint'(env.fe.steps_per_crossing);
    for (longint x = p.window_low; x <= p.window_high; x++) begin
      int  word = eb_model_result(env.sb.model, x, p.channel + 15);
      real truth;
      real error;
      int  bin;
      if (word < 0) begin
        unknown_words++;
        continue;
      end
      if (word[15] || word[13:11] != 0 || word[9:6] != 0) begin
        not_time_words++;
        continue;
      end
      if (!word[5]) continue;
      timed_words++;
      if (x != p.right) begin
        timed_away++;
        continue;
      end
      truth = real'(p.phase_steps) * 16.0 / real'(steps);
      error = real'(int'(signed'(word[4:0]))) - truth;
      bin   = int'((longint'(p.phase_steps) + steps / 2) * 16 / steps);
      if (bin < 0) bin = 0;
      if (bin > 15) bin = 15;
      bin_count[bin]++;
      bin_sum[bin] += error;
      bin_sum2[bin] += error * error;
    end
  endfunction

  virtual function void frame_seen(longint seq);
    for (int g = 0; g < channels; g++) begin
      if (!scored_channel(g)) continue;
      foreach (pending[g][i]) if (pending[g][i].window_high <= seq) measure(pending[g][i]);
    end
    super.frame_seen(seq);
  endfunction

  virtual function void evaluate();
    longint total = 0;
    real    sum = 0.0;
    real    sum2 = 0.0;
    $display(
        "%s: %0d pulses on %0d primaries, %0d timed crossings (%0d in the right crossing, %0d in another of the window), %0d time words no longer in the model",
        name, scored.size(), channels / 2, timed_words, timed_words - timed_away, timed_away,
        unknown_words);
    $display("%s: error of t against the true maximum, by true phase (1 unit = 25/16 ns)", name);
    $display("  phase (units)  crossings  bias (units)  RMS (units)  bias (ns)  RMS (ns)");
    for (int b = 0; b < 16; b++) begin
      real bias = bin_count[b] == 0 ? 0.0 : bin_sum[b] / bin_count[b];
      real rms = bin_count[b] == 0 ? 0.0 : $sqrt(bin_sum2[b] / bin_count[b]);
      $display("  %3d to %3d  %9d  %12.3f  %11.3f  %9.3f  %8.3f", b - 8, b - 7, bin_count[b], bias,
               rms, bias * UNIT_NS, rms * UNIT_NS);
      total += bin_count[b];
      sum += bin_sum[b];
      sum2 += bin_sum2[b];
    end
    if (total != 0)
      $display(
          "%s: all phases: %0d crossings, bias %0.3f units (%0.3f ns), RMS %0.3f units (%0.3f ns)",
          name,
          total,
          sum / total,
          sum / total * UNIT_NS,
          $sqrt(
              sum2 / total
          ),
          $sqrt(
              sum2 / total
          ) * UNIT_NS
      );
    check_capture();
    if (failure != "") return;
    if (not_time_words != 0)
      failure = $sformatf("%0d partner result words are not time words", not_time_words);
    else if (total == 0) failure = "no timed crossing measured";
    else if (scored.size() != population_size[0])
      failure = $sformatf("%0d pulses scored of %0d", scored.size(), population_size[0]);
  endfunction
endclass

function automatic eb_test_base create_target_test(string name, eb_env env);
  eb_test_latency          latency;
  eb_test_throughput       throughput;
  eb_test_efficiency       efficiency;
  eb_test_cycle_counts     cycle_counts;
  eb_test_efficiency_bunch efficiency_bunch;
  eb_test_efficiency_sets  efficiency_sets;
  eb_test_time_resolution  time_resolution;
  case (name)
    "latency", "latency_os": begin
      latency = new(env, name);
      return latency;
    end
    "throughput", "throughput_comp", "throughput_incompressible": begin
      throughput = new(env, name);
      return throughput;
    end
    "efficiency_unsat", "efficiency_sat", "efficiency_os_unsat", "efficiency_os_sat": begin
      efficiency = new(env, name);
      return efficiency;
    end
    "time_resolution": begin
      time_resolution = new(env);
      return time_resolution;
    end
    "cycle_counts": begin
      cycle_counts = new(env);
      return cycle_counts;
    end
    "efficiency_bunch": begin
      efficiency_bunch = new(env);
      return efficiency_bunch;
    end
    "efficiency_sets_unsat", "efficiency_sets_sat": begin
      efficiency_sets = new(env, name);
      return efficiency_sets;
    end
    default: return null;
  endcase
endfunction
