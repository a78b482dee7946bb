// COMMIT written in the first cycle after reset and at points inside the bunch-pattern clear

class eb_test_commit_in_clear extends eb_test_base;
  localparam int RESET_ORBIT = 3564;
  localparam int ORBIT = 40;
  localparam int CLEAR = 256;
  localparam int SEED_OFF = 4095;
  localparam bit [31:0] READOUT_NEW = 32'h0000_1E02;  // window 2, pre 0, latency 30
  localparam int WINDOW_OLD = 5;
  localparam int WINDOW_NEW = 2;

  // shadow writes ahead of the COMMIT write
  localparam int FIRST_CYCLE = 0;  // none, COMMIT in the first open edge
  localparam int ORBIT_ONLY = 1;
  localparam int ALL_SETTINGS = 2;  // orbit length, seeding off, new readout

  string         problems;
  int            latency;  // edges from AWVALID and WVALID rising to a COMMIT handshake

  // the round under way, in edges of env.cycle
  bit            active;
  int            offset;
  longint        first_open;
  longint        bcr_edge;
  longint        boundary;  // commit of the write in the clear
  longint        second_boundary;
  longint        locked_from;
  longint        window_end;
  longint        readout_from;
  int            orbit_after;
  int            threshold_first;
  int            threshold_second;
  longint        accept_edges                                                           [$];
  int            frames_checked;
  int            commit_flags;
  int            object_frames;
  int            frame_errors;

  // frame on its way out
  int            word_index;
  longint        header_edge;
  bit     [15:0] header;

  function new(eb_env env);
    super.new(env, "commit_in_clear");
    min_events = 12;
  endfunction

  function void problem(string what);
    env.sb.note(what);
    if (problems == "") problems = what;
  endfunction

  function void frame_error(string what);
    frame_errors++;
    if (frame_errors <= 5) problem($sformatf("round %0d: %s", offset, what));
  endfunction

  virtual task run();
    start_watch();
    measure_latency();
    one_round(9, 400, ORBIT_ONLY);
    one_round(20, 400, ALL_SETTINGS);
    one_round(131, 400, ALL_SETTINGS);
    one_round(255, 400, ALL_SETTINGS);
    one_round(0, 150, FIRST_CYCLE);
    if (problems != "") failure = problems;
    finish_test();
  endtask

  task start_watch();
    fork
      forever begin
        @(env.sampled);
        if (active && bcr_edge < 0 && env.port.bcr_strobe === 1'b1) bcr_edge = env.cycle;
      end
      forever begin
        @(negedge env.port.clk);
        watch_lanes(env.cycle + 1);
      end
    join_none
  endtask

  function void watch_lanes(longint at);
    if (env.port.lane_sof === 1'b1) begin
      word_index = 0;
      header_edge = at;
      header = env.port.tower_data[15:0];
      header_seen();
    end else begin
      word_index++;
      if (word_index == 1) objects_seen();
    end
  endfunction

  // Frames from the BCR boundary on: the crossing number counts the reset orbit up to the
  // commit and the new orbit from it, and only the two commit crossings carry the flag.
  function void header_seen();
    longint t0 = header_edge - 105;
    longint since;
    int     crossing;
    bit     commit_crossing;
    if (!active || bcr_edge < 0 || boundary < 0 || t0 < bcr_edge + 1 || t0 > window_end) return;
    since = t0 - (bcr_edge + 1);
    if (since % 15 != 0) begin
      frame_error($sformatf(
                  "header %04x in edge %0d, off the crossing grid of the BCR", header, header_edge
                  ));
      return;
    end
    if (t0 < boundary) crossing = int'((since / 15) % RESET_ORBIT);
    else crossing = int'(((t0 - boundary) / 15) % orbit_after);
    commit_crossing = t0 == boundary || t0 == second_boundary;
    if (header[15:4] != 12'(crossing) || header[3:1] != 3'b000 || header[0] != commit_crossing)
      frame_error($sformatf(
                  "frame of T0 %0d (boundary %0d): header %04x, expected crossing %0d, valid, filled, commit %0d",
                  t0,
                  boundary,
                  header,
                  crossing,
                  commit_crossing
                  ));
    frames_checked++;
    if (header[0]) commit_flags++;
  endfunction

  // object counts of word 1 under the threshold in force
  function void objects_seen();
    longint t0 = header_edge - 105;
    int     count = 0;
    int     threshold;
    if (!active || boundary < 0 || t0 < boundary || t0 > window_end || header[3]) return;
    for (int j = 0; j < knobs.num_slices / 4; j++) count += int'(env.port.object_data[16*j+12+:4]);
    threshold = second_boundary >= 0 && t0 >= second_boundary ? threshold_second : threshold_first;
    if (threshold == SEED_OFF && count != 0)
      frame_error($sformatf("frame of T0 %0d: %0d objects under threshold %0d", t0, count, SEED_OFF
                  ));
    if (t0 >= locked_from && count != 0) object_frames++;
  endfunction

  task wait_edge(longint target);
    if (env.cycle > target)
      problem($sformatf("round %0d: edge %0d already passed (now %0d)", offset, target, env.cycle));
    while (env.cycle < target) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  task accept_at(longint target);
    wait_edge(target - 1);
    accept();
    accept_edges.push_back(target);
  endtask

  // a reset from the next edge on; accesses posted now start when the ports open
  task reset_round();
    env.reset_edges = 6;
    env.wait_cycles(1);
  endtask

  task wait_open();
    while (!eb_model_ports_closed(env.sb.model)) env.wait_cycles(1);
    while (eb_model_ports_closed(env.sb.model)) env.wait_cycles(1);
    first_open = env.cycle;
    if (first_open != env.last_low_cycle + 3 || eb_model_t0(env.sb.model, 0) != first_open)
      fail($sformatf(
           "ports open in edge %0d, rst_n last low in %0d, model T0(0) %0d",
           first_open,
           env.last_low_cycle,
           eb_model_t0(
               env.sb.model, 0
           )
           ));
  endtask

  // COMMIT writes of 0 after the clear change nothing and time the usual handshake
  task measure_latency();
    int seen[$];
    knobs.axil_stagger = 0;
    reset_round();
    wait_open();
    wait_edge(first_open + CLEAR + 60);
    repeat (3) begin
      eb_axil_txn probe;
      longint     posted;
      do env.wait_cycles(1); while (env.fe.next_phase() != 2);
      probe  = env.axil.post_write(REG_COMMIT, 0);
      posted = env.cycle;
      while (!probe.done) env.wait_cycles(1);
      if (probe.aw_cycle != probe.w_cycle)
        problem($sformatf(
                "COMMIT probe: AW taken in edge %0d and W in %0d", probe.aw_cycle, probe.w_cycle));
      seen.push_back(int'(probe.handshake_cycle - posted - 1));
    end
    latency = seen[0];
    $display("%s: COMMIT handshake %0d edges after AWVALID and WVALID rose", name, latency);
    if (seen[1] != latency || seen[2] != latency || latency < 0 || latency > 5)
      fail($sformatf(
           "COMMIT handshakes %0d, %0d and %0d edges after AWVALID and WVALID rose, expected one value of 0 to 5",
           seen[0],
           seen[1],
           seen[2]
           ));
  endtask

  task read_pending(string when, bit pending);
    bit [31:0] value;
    env.read(REG_COMMIT, value);
    if (value[0] != pending || value[1])
      problem($sformatf(
              "round %0d: COMMIT read %08x %s (edge %0d after the first open one), expected pending %0d, no hold-off",
              offset,
              value,
              when,
              env.cycle - first_open,
              pending
              ));
  endtask

  // Each round starts from its own reset. A FIRST_CYCLE round posts a SEED_THRESHOLD write
  // behind its COMMIT, which must wait for the first BCR. A BCR boundary inside the clear does
  // not take the commit, which then waits a whole reset orbit. The other rounds commit the seed
  // threshold once more after the lanes have locked.
  task one_round(int commit_offset, int bcr_offset, int kind);
    eb_axil_txn commit_txn;
    eb_axil_txn first_read;
    eb_axil_txn held;
    eb_axil_txn shadow;
    longint     bcr_boundary;
    longint     late_read;
    longint     early_accept;
    longint     lane_errors = eb_model_stat(env.sb.model, STAT_LANE_ERRORS);
    longint     commits = eb_model_stat(env.sb.model, STAT_COMMITS);
    int         commits_expected;

    offset = commit_offset;
    env.wait_axil_idle();
    active = 0;
    bcr_edge = -1;
    boundary = -1;
    second_boundary = -1;
    window_end = 64'h7FFF_FFFF_FFFF_FFFF;
    readout_from = 64'h7FFF_FFFF_FFFF_FFFF;
    orbit_after = kind == FIRST_CYCLE ? RESET_ORBIT : ORBIT;
    threshold_first = kind == ORBIT_ONLY ? 0 : SEED_OFF;
    threshold_second = kind == ORBIT_ONLY ? SEED_OFF : 0;
    accept_edges.delete();
    frames_checked = 0;
    commit_flags = 0;
    object_frames = 0;
    frame_errors = 0;
    knobs.pulse_per_mille = 0;
    knobs.axil_stagger = 0;
    knobs.orbit_length = RESET_ORBIT;
    env.fe.orbit_length = RESET_ORBIT;
    env.events.keep_events = 1;
    env.events.events.delete();

    // posted in reset, so the accesses start in the first open edge
    reset_round();
    if (kind == FIRST_CYCLE) begin
      commit_txn = env.axil.post_write(REG_COMMIT, 1);
      first_read = env.axil.post_read(REG_ORBIT_LENGTH);
      held = env.axil.post_write(REG_SEED_THRESHOLD, SEED_OFF);
      accept();
    end else begin
      shadow = env.axil.post_write(REG_ORBIT_LENGTH, ORBIT - 1);
      if (kind == ALL_SETTINGS) begin
        void'(env.axil.post_write(REG_SEED_THRESHOLD, SEED_OFF));
        shadow = env.axil.post_write(REG_READOUT_CONFIG, READOUT_NEW);
      end
    end
    wait_open();
    active = 1;
    if (kind == FIRST_CYCLE) begin
      accept_edges.push_back(first_open);
      while (!commit_txn.done || !first_read.done) env.wait_cycles(1);
      if (env.last_l1a_cycle != first_open)
        problem($sformatf("accept in edge %0d, first open edge %0d", env.last_l1a_cycle, first_open
                ));
      if (first_read.ar_cycle != first_open || first_read.rdata != RESET_ORBIT - 1)
        problem($sformatf(
                "ORBIT_LENGTH read with AR in edge %0d read %08x, expected edge %0d and %08x",
                first_read.ar_cycle,
                first_read.rdata,
                first_open,
                RESET_ORBIT - 1
                ));
      if (commit_txn.aw_cycle != commit_txn.w_cycle || commit_txn.handshake_cycle < first_open ||
          commit_txn.handshake_cycle > first_open + latency)
        problem($sformatf(
                "COMMIT posted in reset: AW in edge %0d, W in %0d, expected both by edge %0d (the first open edge plus %0d)",
                commit_txn.aw_cycle,
                commit_txn.w_cycle,
                first_open + latency,
                latency
                ));
    end else begin
      wait_edge(first_open + commit_offset - 1 - latency);
      if (env.axil.busy())
        problem($sformatf(
                "round %0d: shadow writes still running when COMMIT was due (the last one answered in edge %0d after the first open one)",
                offset,
                shadow.done ? shadow.done_cycle - first_open : -1
                ));
      commit_txn = env.axil.post_write(REG_COMMIT, 1);
      while (!commit_txn.done) env.wait_cycles(1);
      if (commit_txn.aw_cycle != first_open + commit_offset ||
          commit_txn.w_cycle != first_open + commit_offset)
        problem($sformatf(
                "round %0d: COMMIT handshake AW in edge %0d and W in %0d after the first open edge, expected %0d for both (the clear does not hold it off)",
                offset,
                commit_txn.aw_cycle - first_open,
                commit_txn.w_cycle - first_open,
                commit_offset
                ));
    end

    // pending while the clear runs, and up to the BCR
    read_pending("after the COMMIT write", 1);
    late_read = first_open + (bcr_offset < CLEAR ? bcr_offset - 20 : CLEAR - 12);
    early_accept = first_open + (bcr_offset < CLEAR ? 100 : 300);
    if (early_accept < late_read) accept_at(early_accept);
    if (env.cycle < late_read - 8) begin
      wait_edge(late_read);
      read_pending("later in the clear", 1);
    end
    if (early_accept >= late_read) accept_at(early_accept);

    wait_edge(first_open + bcr_offset - 1);
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(2);
    if (bcr_edge != first_open + bcr_offset)
      fail($sformatf(
           "round %0d: BCR seen in edge %0d, driven for %0d",
           offset,
           bcr_edge,
           first_open + bcr_offset
           ));
    bcr_boundary = bcr_edge + 1;
    boundary = bcr_boundary >= first_open + CLEAR ? bcr_boundary : bcr_boundary + 15 * RESET_ORBIT;
    if (kind == ALL_SETTINGS) readout_from = boundary;
    locked_from = bcr_boundary + 15 * (boundary == bcr_boundary ? orbit_after : RESET_ORBIT);
    knobs.pulse_per_mille = 20;

    // the shadow write held while the commit is pending ends after the BCR
    if (kind == FIRST_CYCLE) begin
      while (!held.done) env.wait_cycles(1);
      if (held.handshake_cycle <= bcr_edge || held.handshake_cycle > bcr_boundary + 30)
        problem($sformatf(
                "SEED_THRESHOLD write behind the pending COMMIT: handshake in edge %0d, BCR in %0d, expected after the BCR and within 30 edges of it",
                held.handshake_cycle,
                bcr_edge
                ));
    end
    if (boundary != bcr_boundary) begin
      wait_edge(bcr_boundary + 150);
      read_pending("after a BCR boundary inside the clear", 1);
      accept_at(bcr_boundary + 15 * 12 + 7);
    end

    // the commit: the new orbit in the front end as well
    wait_edge(boundary + 2);
    env.fe.orbit_length = orbit_after;
    knobs.orbit_length  = orbit_after;
    if (eb_model_orbit_length(env.sb.model) != orbit_after)
      problem($sformatf(
              "round %0d: model orbit length %0d after the commit, expected %0d",
              offset,
              eb_model_orbit_length(
                  env.sb.model
              ),
              orbit_after
              ));
    // With latency 30 an accept in crossing 30 reads crossing 0, the first after reset, and its
    // data-loss rule is not what this test is about, so the accept comes a crossing later.
    if (locked_from > boundary) accept_at(boundary + 15 * 4 + 7);

    wait_edge(locked_from + 30);
    for (int s = 0; s < knobs.num_slices; s++) begin
      if (eb_model_lane_state(env.sb.model, s) != 2)
        problem($sformatf(
                "round %0d: lane %0d in model state %0d one orbit after the BCR",
                offset,
                s,
                eb_model_lane_state(
                    env.sb.model, s
                )
                ));
      void'(env.axil.post_read(lane_address(s, WORD_LANE_STATUS)));
    end
    accept_at(locked_from + 15 * 4 + 7);

    if (kind != FIRST_CYCLE) begin
      eb_axil_txn second;
      wait_edge(locked_from + 15 * 8);
      if (kind == ORBIT_ONLY) begin
        env.write(REG_READOUT_CONFIG, READOUT_NEW);
        env.write(REG_SEED_THRESHOLD, SEED_OFF);
      end else begin
        env.write(REG_SEED_THRESHOLD, 0);
      end
      second = env.axil.post_write(REG_COMMIT, 1);
      while (!second.done) env.wait_cycles(1);
      second_boundary = boundary + 15 * orbit_after *
          ((second.handshake_cycle + 2 - boundary + 15 * orbit_after - 1) / (15 * orbit_after));
      if (kind == ORBIT_ONLY) readout_from = second_boundary;
      window_end = second_boundary + 15 * 30;
      accept_at(second_boundary + 15 * 4 + 7);
    end else begin
      window_end = boundary + 15 * 30;
    end
    accept_at(window_end - 15 * 6);
    wait_edge(window_end + 105 + 20);
    knobs.pulse_per_mille = 0;
    drain();

    commits_expected = kind == FIRST_CYCLE ? 1 : 2;
    if (frames_checked != (window_end - bcr_boundary) / 15 + 1 || commit_flags != commits_expected)
      problem($sformatf(
              "round %0d: %0d frames checked from the BCR boundary, %0d with the commit flag, expected %0d and %0d",
              offset,
              frames_checked,
              commit_flags,
              (window_end - bcr_boundary) / 15 + 1,
              commits_expected
              ));
    if (eb_model_stat(env.sb.model, STAT_COMMITS) - commits != commits_expected)
      problem($sformatf(
              "round %0d: %0d commits in the model, expected %0d",
              offset,
              eb_model_stat(
                  env.sb.model, STAT_COMMITS
              ) - commits,
              commits_expected
              ));
    if (kind != FIRST_CYCLE && object_frames == 0)
      problem($sformatf("round %0d: no frame with objects after the lanes locked", offset));
    if (eb_model_stat(env.sb.model, STAT_LANE_ERRORS) != lane_errors)
      problem($sformatf(
              "round %0d: %0d lane errors",
              offset,
              eb_model_stat(
                  env.sb.model, STAT_LANE_ERRORS
              ) - lane_errors
              ));
    check_windows();
    active = 0;
    $display(
        "%s round %0d: first open edge %0d, COMMIT handshake %0d edges after it, BCR %0d edges after it, commit at T0 %0d (%0d edges after the first open one), second commit at %0d; %0d frames checked, %0d with the commit flag, %0d with objects, %0d events, %0d mismatches so far",
        name, offset, first_open, commit_txn.handshake_cycle - first_open, bcr_edge - first_open,
        boundary, boundary - first_open, second_boundary, frames_checked, commit_flags,
        object_frames, env.events.events.size(), env.sb.mismatches());
  endtask

  // window W of every event, from header beat 1, against the readout in force at its accept
  function void check_windows();
    if (env.events.events.size() != accept_edges.size()) begin
      problem($sformatf(
              "round %0d: %0d events for %0d accepts",
              offset,
              env.events.events.size(),
              accept_edges.size()
              ));
      return;
    end
    foreach (accept_edges[i]) begin
      int window = accept_edges[i] >= readout_from ? WINDOW_NEW : WINDOW_OLD;
      bit [63:0] beat = env.events.events[i].beats[1];
      if (int'(beat[55:53]) != window)
        problem($sformatf(
                "round %0d: event of the accept in edge %0d has window %0d, expected %0d",
                offset,
                accept_edges[i],
                beat[55:53],
                window
                ));
    end
  endfunction
endclass

function automatic eb_test_base create_clear_test(string name, eb_env env);
  eb_test_commit_in_clear commit_in_clear;
  case (name)
    "commit_in_clear": begin
      commit_in_clear = new(env);
      return commit_in_clear;
    end
    default: return null;
  endcase
endfunction
