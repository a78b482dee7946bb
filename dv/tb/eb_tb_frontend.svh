// Front end: crossing timebase, ADC samples with pulses and noise, deserializer lanes

typedef class eb_frontend;

class eb_pulse;
  int     channel;
  longint start;  // pulse table steps after the start of front-end crossing 0
  longint peak;  // time of the maximum, same scale
  int     amplitude;

  function new(int channel, longint start, int amplitude);
    this.channel = channel;
    this.start = start;
    this.amplitude = amplitude;
  endfunction
endclass

class eb_lane_driver;
  int             lane;
  int             skew;
  bit             lost;
  bit             markers                                                               = 1;
  bit      [15:0] history                                                     [16];
  eb_pulse        active                                                      [15] [$];
  longint         last_pulse                                                  [15];
  longint         parity_seq                                                  [ $];
  int             parity_channel                                              [ $];
  int             pedestal                                                    [15];
  int             override[longint];  // raw code of (crossing * 16 + channel)

  function new(int lane, int skew, int pedestal);
    this.lane = lane;
    this.skew = skew;
    foreach (this.pedestal[c]) this.pedestal[c] = pedestal;
    foreach (last_pulse[c]) last_pulse[c] = -1000;
  endfunction

  function void clear();
    foreach (history[i]) history[i] = '0;
    foreach (active[c]) active[c].delete();
    foreach (last_pulse[c]) last_pulse[c] = -1000;
    parity_seq.delete();
    parity_channel.delete();
    override.delete();
  endfunction

  // an injected parity error on the word of (front-end crossing, channel)
  function void inject_parity(longint seq, int channel);
    parity_seq.push_back(seq);
    parity_channel.push_back(channel);
  endfunction

  function int signal(eb_frontend fe, int c, longint n);
    int value = pedestal[c] + fe.noise_sample();
    longint now = n * fe.steps_per_crossing + fe.sample_offset(lane);
    if (fe.knobs.train_on) value += fe.train_offset(15 * lane + c);
    for (int i = active[c].size() - 1; i >= 0; i--) begin
      longint t = now - active[c][i].start;
      if (t >= fe.entries) active[c].delete(i);
      else if (t >= 0)
        value += int'((longint'(active[c][i].amplitude) * fe.shape[t] + 32768) >>> 16);
    end
    if (value < 0) value = 0;
    if (value > 16383) value = 16383;
    return value;
  endfunction

  function bit [15:0] next_word(eb_frontend fe);
    bit [15:0] word;
    int c = fe.phase;
    bit flip = 0;
    word[13:0] = 14'(signal(fe, c, fe.seq));
    if (fe.knobs.random_codes != 0) word[13:0] = 14'($urandom_range(0, 16383));
    if (override.exists(fe.seq * 16 + c)) begin
      word[13:0] = 14'(override[fe.seq*16+c]);
      override.delete(fe.seq * 16 + c);
    end
    word[14] = markers && fe.crossing == 0 && c == 0;
    word[15] = ^word[14:0];
    for (int i = parity_seq.size() - 1; i >= 0; i--) begin
      if (parity_seq[i] == fe.seq && parity_channel[i] == c) begin
        flip = 1;
        parity_seq.delete(i);
        parity_channel.delete(i);
      end else if (parity_seq[i] < fe.seq) begin
        parity_seq.delete(i);
        parity_channel.delete(i);
      end
    end
    if (fe.knobs.parity_per_million > 0 && $urandom_range(0, 999999) < fe.knobs.parity_per_million)
      flip = 1;
    if (flip) word[15] = ~word[15];
    if (lost) word = '0;
    for (int i = 15; i > 0; i--) history[i] = history[i-1];
    history[0] = word;
    return history[skew];
  endfunction
endclass

// With oversampled set, lane 2p+1 carries the late samples of lane 2p: word (n, c) of the odd
// lane is the signal of primary channel 30p+c taken half a crossing after the on-time sample of
// crossing n - late_delay, with the noise and pedestal of partner channel 30p+15+c. Pulses go to
// primaries only, so add_pulse and random_pulses put nothing on a partner channel, while
// set_sample still overrides any word. Each lane has its own skew (lanes[s].skew, 0 to 15
// cycles). Every pulse in the log keeps its true maximum in pulse-table steps (eb_pulse.peak),
// and crossing n samples at n * steps_per_crossing on the same scale.
class eb_frontend;
  eb_knobs       knobs;
  bit            oversampled;
  int            late_delay;
  bit            paired;
  int            peak_steps;
  int            phase;
  int            crossing;
  longint        seq;
  int            orbit_length;
  bit            running;
  bit            realign_next;
  int            shape             [];
  int            entries;
  int            steps_per_ns                                                    = 4;
  int            steps_per_crossing                                              = 100;
  int            noise             [];
  int            noise_index;
  int            coefficients      [5 ];
  int            drop;
  bit            tables_ok;
  eb_lane_driver lanes             [];
  eb_pulse       log               [$ ];
  int            train_level       [$ ];  // 1/16 ADC counts, by crossing number

  function new(eb_knobs knobs);
    this.knobs = knobs;
    orbit_length = knobs.orbit_length;
    lanes = new[knobs.num_slices];
    foreach (lanes[s]) lanes[s] = new(s, knobs.skew[s], knobs.pedestal);
    tables_ok = load_tables();
  endfunction

  // Tables written by dv/scripts/pulses.py
  function bit load_tables();
    int    fd;
    int    value;
    string key;
    string line;
    fd = $fopen({knobs.pulse_dir, "/pulse_info.txt"}, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "steps_per_ns %d", value) == 1) steps_per_ns = value;
      else if ($sscanf(line, "entries %d", value) == 1) entries = value;
      else if ($sscanf(line, "drop %d", value) == 1) drop = value;
      else if ($sscanf(
              line,
              "coefficients %d %d %d %d %d",
              coefficients[0],
              coefficients[1],
              coefficients[2],
              coefficients[3],
              coefficients[4]
          ) == 5);
    end
    $fclose(fd);
    steps_per_crossing = 25 * steps_per_ns;
    if (entries <= 0) return 0;
    shape = new[entries];
    fd = $fopen({knobs.pulse_dir, "/pulse_shape.hex"}, "r");
    if (fd == 0) return 0;
    for (int i = 0; i < entries; i++) if ($fscanf(fd, "%h", shape[i]) != 1) return 0;
    $fclose(fd);
    peak_steps = 0;
    foreach (shape[i]) if (shape[i] > shape[peak_steps]) peak_steps = i;
    noise = new[65536];
    fd = $fopen({knobs.pulse_dir, "/noise.hex"}, "r");
    if (fd == 0) return 0;
    for (int i = 0; i < 65536; i++) begin
      if ($fscanf(fd, "%h", value) != 1) return 0;
      noise[i] = value >= 32768 ? value - 65536 : value;
    end
    $fclose(fd);
    return 1;
  endfunction

  // Train baseline of channel g at the current crossing number. The level starts from the floor
  // at crossing 0 of every orbit, as after an abort gap, so the pattern does not depend on the
  // orbit length.
  function int train_offset(int g);
    while (train_level.size() <= crossing) begin
      int x;
      int level;
      int target;
      int rate;
      bit in_train;
      x = train_level.size();
      level = x == 0 ? 16 * knobs.train_floor : train_level[x-1];
      in_train = x >= knobs.train_start &&
          (x - knobs.train_start) % (knobs.train_length + knobs.train_gap) < knobs.train_length;
      target = 16 * (in_train ? knobs.train_peak : knobs.train_floor);
      rate = in_train ? knobs.train_rise : knobs.train_decay;
      train_level.push_back(level + (target - level) * rate / 16);
    end
    return int'(real'(train_level[crossing]) * knobs.train_scale[g] / 1600.0);
  endfunction

  // to be called after the train knobs change
  function void train_changed();
    train_level.delete();
  endfunction

  function int noise_sample();
    int n = noise[noise_index];
    noise_index = (noise_index + 1) & 16'hFFFF;
    return int'((longint'(n) * knobs.noise_sigma + 32768) >>> 16);
  endfunction

  function void stop();
    running = 0;
    realign_next = 0;
    foreach (lanes[s]) lanes[s].clear();
  endfunction

  // Lane pairs
  function bit partner_lane(int s);
    return oversampled && s % 2 == 1;
  endfunction

  function bit partner_channel(int g);
    return partner_lane(g / 15);
  endfunction

  // sampling instant of a lane relative to its crossing, in pulse-table steps
  function longint sample_offset(int s);
    if (!partner_lane(s)) return 0;
    return longint'(steps_per_crossing / 2) - longint'(late_delay) * steps_per_crossing;
  endfunction

  // When the mode changes, the odd lanes drop what they carried. A late lane starts with the
  // pulses of its primary that are still running.
  function void pair_lanes();
    paired = oversampled;
    for (int s = 1; s < lanes.size(); s += 2) begin
      foreach (lanes[s].active[c]) begin
        lanes[s].active[c].delete();
        lanes[s].last_pulse[c] = -1000;
        if (oversampled) lanes[s].active[c] = lanes[s-1].active[c];
      end
    end
  endfunction

  // state for the next edge
  function void step();
    if (oversampled != paired) pair_lanes();
    if (!running) begin
      running = 1;
      phase = 0;
      crossing = 0;
      seq = 0;
    end else if (realign_next) begin
      realign_next = 0;
      phase = 0;
      crossing = 0;
      seq++;
    end else if (phase == 14) begin
      phase = 0;
      crossing = (crossing + 1 >= orbit_length) ? 0 : crossing + 1;
      seq++;
    end else begin
      phase++;
    end
    if (phase == 0) random_pulses();
  endfunction

  function bit [255:0] words();
    bit [255:0] all = '0;
    foreach (lanes[s]) all[16*s+:16] = lanes[s].next_word(this);
    return all;
  endfunction

  function void add_pulse(int g, longint pulse_seq, int offset_steps, int amplitude);
    eb_pulse p;
    int s = g / 15;
    int c = g % 15;
    if (partner_channel(g)) return;
    p = new(g, pulse_seq * steps_per_crossing + offset_steps, amplitude);
    p.peak = p.start + longint'(peak_steps);
    lanes[s].active[c].push_back(p);
    lanes[s].last_pulse[c] = pulse_seq;
    if (oversampled && s + 1 < lanes.size()) lanes[s+1].active[c].push_back(p);
    if (knobs.pulse_log) log.push_back(p);
  endfunction

  function void set_sample(int g, longint sample_seq, int raw);
    lanes[g/15].override[sample_seq*16+g%15] = raw;
  endfunction

  // front-end crossing and phase of the next edge
  function int next_phase();
    if (!running || realign_next || phase == 14) return 0;
    return phase + 1;
  endfunction

  function int next_crossing();
    if (!running || realign_next) return 0;
    if (phase == 14) return (crossing + 1 >= orbit_length) ? 0 : crossing + 1;
    return crossing;
  endfunction

  function longint next_seq();
    if (!running) return 0;
    if (realign_next || phase == 14) return seq + 1;
    return seq;
  endfunction

  function int random_amplitude();
    if (knobs.pulse_saturated_per_mille > 0 && $urandom_range(
            0, 999
        ) < knobs.pulse_saturated_per_mille)
      return 16383 * (150 + $urandom_range(0, 4850)) / 100;
    return $urandom_range(knobs.pulse_min_amplitude, knobs.pulse_max_amplitude);
  endfunction

  function void random_pulses();
    if (knobs.pulse_per_mille == 0) return;
    foreach (lanes[s]) begin
      if (partner_lane(s)) continue;
      for (int c = 0; c < 15; c++) begin
        if ($urandom_range(0, 999) >= knobs.pulse_per_mille) continue;
        if (lanes[s].last_pulse[c] + knobs.pulse_isolation > seq + 1) continue;
        add_pulse(15 * s + c, seq + 1, $urandom_range(0, steps_per_crossing - 1),
                  random_amplitude());
      end
    end
  endfunction
endclass
