// Coefficient sets: train positions and sets computed by the testbench, and a noise-free copy
// of the reference model

localparam int SET_WORD_COEF01 = 0;
localparam int SET_WORD_COEF23 = 1;
localparam int SET_WORD_COEF4 = 2;

function automatic bit [31:0] limits_word(int l1, int l2, int l3);
  return 32'(l1 & 'hFF) | (32'(l2 & 'hFF) << 8) | (32'(l3 & 'hFF) << 16);
endfunction

function automatic int set_of_position(int position, int limits[3]);
  if (position == 0) return 0;
  for (int k = 0; k < 3; k++) if (position <= limits[k]) return k + 1;
  return 0;
endfunction

// Train position and set of every crossing, from the pattern and limits that the test wrote
// and the commits and crossing starts of the model. It also keeps the crossing of every accept.
class eb_set_tracker;
  eb_env         env;
  bit     [31:0] pattern_shadow     [ 128];
  bit     [31:0] pattern_active     [ 128];
  int            limits_shadow      [   3];
  int            limits_active      [   3];
  int            position;
  longint        last_seq;
  longint        commits_seen;
  longint        ring_seq           [4096];
  int            ring_position      [4096];
  int            ring_set           [4096];
  int            ring_crossing      [4096];
  longint        ring_t0            [4096];
  longint        accept_seq         [   $];
  bit            running;
  longint        crossings_compared;
  longint        disagreements;

  function new(eb_env env);
    this.env = env;
    foreach (ring_seq[i]) ring_seq[i] = -1;
    clear();
  endfunction

  function int slot(longint seq);
    return int'(seq & 4095);
  endfunction

  // reset state: the pattern cleared, every crossing filled, limits zero, and the crossing before
  // the first one counts as empty
  function void clear();
    foreach (pattern_shadow[w]) pattern_shadow[w] = '0;
    foreach (pattern_active[w]) pattern_active[w] = '0;
    limits_shadow = '{0, 0, 0};
    limits_active = '{0, 0, 0};
    position = 0;
    last_seq = -1;
    accept_seq.delete();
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

  function void update();
    longint seq = eb_model_seq(env.sb.model);
    if (seq < 0) begin
      clear();
      return;
    end
    if (seq != last_seq) begin
      int crossing = eb_model_crossing(env.sb.model);
      longint commits = eb_model_stat(env.sb.model, STAT_COMMITS);
      bit empty;
      if (commits != commits_seen) begin
        commits_seen   = commits;
        pattern_active = pattern_shadow;
        limits_active  = limits_shadow;
      end
      empty = pattern_active[(crossing>>5)&127][crossing&31];
      position = empty ? 0 : (position >= 255 ? 255 : position + 1);
      ring_seq[slot(seq)] = seq;
      ring_position[slot(seq)] = position;
      ring_set[slot(seq)] = set_of_position(position, limits_active);
      ring_crossing[slot(seq)] = crossing;
      ring_t0[slot(seq)] = env.cycle;
      last_seq = seq;
      compare_model(seq);
    end
    if (env.port.l1a_strobe === 1'b1 && eb_model_ports_closed(env.sb.model) == 0)
      accept_seq.push_back(seq);
  endfunction

  // the position and set of the model, which computes them on its own
  function void compare_model(longint seq);
    int model_position = eb_model_position_of(env.sb.model, seq);
    int model_set = eb_model_set_of(env.sb.model, seq);
    if (model_position < 0 || model_set < 0) return;
    crossings_compared++;
    if (model_position == ring_position[slot(seq)] && model_set == ring_set[slot(seq)]) return;
    disagreements++;
    if (disagreements <= 10)
      $display(
          $sformatf(
              "crossing seq %0d (crossing %0d): position %0d set %0d by the testbench, position %0d set %0d by the model",
              seq,
              ring_crossing[slot(
                  seq
              )],
              ring_position[slot(
                  seq
              )],
              ring_set[slot(
                  seq
              )],
              model_position,
              model_set
          )
      );
  endfunction

  // empty when the testbench and the model agree on every crossing they both know
  function string verdict();
    if (crossings_compared == 0) return "no crossing position compared with the model";
    if (disagreements != 0)
      return $sformatf(
          "train position or set of %0d of %0d crossings differ between the testbench and the model",
          disagreements,
          crossings_compared
      );
    return "";
  endfunction

  function int set_of(longint seq);
    if (seq < 0 || ring_seq[slot(seq)] != seq) return -1;
    return ring_set[slot(seq)];
  endfunction

  function int position_of(longint seq);
    if (seq < 0 || ring_seq[slot(seq)] != seq) return -1;
    return ring_position[slot(seq)];
  endfunction

  // crossing seq of an edge of the testbench, -1 when it is no longer known
  function longint seq_at_cycle(longint cycle);
    for (longint s = last_seq; s >= 0 && s > last_seq - 4000; s--) begin
      if (ring_seq[slot(s)] != s) return -1;
      if (ring_t0[slot(s)] <= cycle) return s;
    end
    return -1;
  endfunction

  // sets of crossings seq-2 to seq+2 as text, and whether they differ
  function bit set_change_near(longint seq, output string sets);
    int first = set_of(seq - 2);
    bit change = 0;
    sets = "";
    for (longint s = seq - 2; s <= seq + 2; s++) begin
      int k = set_of(s);
      sets = {sets, k < 0 ? "?" : $sformatf("%0d", k)};
      if (k != first) change = 1;
    end
    return change;
  endfunction

  // shadow copies follow the writes of the test once they are answered
  function void pattern_written(int word, bit [31:0] data);
    pattern_shadow[word&127] = data;
  endfunction

  function void limits_written(bit [31:0] data);
    limits_shadow = '{int'(data[7:0]), int'(data[15:8]), int'(data[23:16])};
  endfunction
endclass

// A second reference model fed with the same reset, BCRs and register writes as the block, but
// with the input lanes of the pulses alone: no noise, no parity errors. Its identifications are
// the noise-free ones, with the sets that the crossings actually use.
class eb_clean_model;
  eb_env         env;
  chandle        model;
  bit     [15:0] history       [16][16];
  bit            aw_seen;
  bit            w_seen;
  bit     [15:0] aw_addr;
  bit     [31:0] w_data;
  bit     [ 3:0] w_strb;
  longint        writes;
  longint        marker_errors;
  bit            running;

  function new(eb_env env);
    this.env = env;
    model = eb_model_new(env.knobs.num_slices);
    foreach (history[s, i]) history[s][i] = '0;
  endfunction

  task start();
    if (running) return;
    running = 1;
    fork
      forever begin
        @(posedge env.port.clk);
        step();
      end
    join_none
  endtask

  // the raw code of front-end crossing n of channel c of lane s, as eb_lane_driver.signal
  // gives it without noise
  function int raw(int s, int c, longint n);
    eb_lane_driver lane = env.fe.lanes[s];
    int value = lane.pedestal[c];
    longint now = n * env.fe.steps_per_crossing;
    if (env.knobs.train_on) value += env.fe.train_offset(15 * s + c);
    foreach (lane.active[c][i]) begin
      longint t = now - lane.active[c][i].start;
      if (t >= 0 && t < env.fe.entries)
        value += int'((longint'(lane.active[c][i].amplitude) * env.fe.shape[t] + 32768) >>> 16);
    end
    if (value < 0) value = 0;
    if (value > 16383) value = 16383;
    return value;
  endfunction

  // Called on every rising edge, where the lanes hold the words the front end made on the
  // falling edge before
  function void step();
    bit [255:0] lanes = '0;
    int strobes = env.port.bcr_strobe === 1'b1 ? STROBE_BCR : 0;
    if (env.fe.running) begin
      foreach (env.fe.lanes[s]) begin
        eb_lane_driver lane = env.fe.lanes[s];
        bit [15:0] word;
        word[13:0] = 14'(raw(s, env.fe.phase, env.fe.seq));
        word[14]   = lane.markers && env.fe.crossing == 0 && env.fe.phase == 0;
        word[15]   = ^word[14:0];
        if (lane.lost) word = '0;
        for (int i = 15; i > 0; i--) history[s][i] = history[s][i-1];
        history[s][0]   = word;
        lanes[16*s+:16] = history[s][lane.skew];
        if (lanes[16*s+14] !== env.port.lane_data[16*s+14]) marker_errors++;
      end
    end else begin
      foreach (history[s, i]) history[s][i] = '0;
    end
    eb_model_cycle(model, int'(env.port.rst_n), strobes, lanes);

    // the writes of the block, on the edge of the later of AW and W
    if (eb_model_ports_closed(model) != 0) begin
      aw_seen = 0;
      w_seen  = 0;
      return;
    end
    if (env.axil_vif.awvalid === 1'b1 && env.axil_vif.awready === 1'b1) begin
      aw_seen = 1;
      aw_addr = env.axil_vif.awaddr;
    end
    if (env.axil_vif.wvalid === 1'b1 && env.axil_vif.wready === 1'b1) begin
      w_seen = 1;
      w_data = env.axil_vif.wdata;
      w_strb = env.axil_vif.wstrb;
    end
    if (aw_seen && w_seen) begin
      void'(eb_model_write(model, 32'(aw_addr), w_data, 32'(w_strb)));
      writes++;
      aw_seen = 0;
      w_seen  = 0;
    end
  endfunction

  // 1 identified, 0 not, -1 unknown
  function int identified(longint seq, int g);
    int word = eb_model_result(model, seq, g);
    if (word < 0) return -1;
    return (word >> 10) & 1;
  endfunction
endclass
