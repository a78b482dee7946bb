// COMMIT written in the cycle of the first BCR after reset, and one cycle either side

class eb_test_commit_first_bcr extends eb_test_base;
  localparam int ORBIT = 3564;  // reset length, never committed here
  localparam int WINDOW = ORBIT + 60;  // crossings checked from the BCR boundary on
  localparam int BCR_PHASE = 7;
  localparam bit [31:0] READOUT_NEW = 32'h1_1E13;  // window 3, pre 1, latency 30, suppression

  string  problems;
  int     latency;  // edges from posting a write to its handshake

  // the round under way, in edges of env.cycle
  bit     active;
  int     offset;
  longint bcr_edge;
  longint aw_edge;
  longint w_edge;
  int     commit_crossing;  // crossings from the BCR boundary to the expected commit
  int     old_frames;
  int     new_frames;
  int     commit_flags;
  int     empty_flags;
  int     frame_errors;

  function new(eb_env env);
    super.new(env, "commit_first_bcr");
    min_events = 20;
    knobs.orbit_length = ORBIT;
    env.fe.orbit_length = ORBIT;
    zs_threshold = 250;
    peak_threshold = 30;
    cal_offset = 3;
    cal_slope = 11;
  endfunction

  function void problem(string what);
    env.sb.note(what);
    if (problems == "") problems = what;
  endfunction

  function bit new_empty(int x);
    return x % 12 >= 9;
  endfunction

  virtual task run();
    start_watch();
    for (int k = -1; k <= 1; k++) one_round(k);
    if (problems != "") failure = problems;
    finish_test();
  endtask

  // BCR strobes and COMMIT handshakes as sampled on each edge, and every frame header on its
  // way out
  task start_watch();
    fork
      forever begin
        @(env.sampled);
        watch_edge();
      end
      forever begin
        @(negedge env.port.clk);
        if (env.port.lane_sof === 1'b1) header_seen(env.cycle + 1, env.port.tower_data[15:0]);
      end
    join_none
  endtask

  function void watch_edge();
    bit commit_address = env.axil_vif.awaddr[15:2] == REG_COMMIT[15:2];
    if (!active) return;
    if (env.port.bcr_strobe === 1'b1 && bcr_edge < 0) bcr_edge = env.cycle;
    if (env.axil_vif.awvalid === 1'b1 && env.seen_transfer[5] && commit_address &&
        env.axil_vif.wdata[0] && aw_edge < 0)
      aw_edge = env.cycle;
    if (env.axil_vif.wvalid === 1'b1 && env.seen_transfer[4] && commit_address &&
        env.axil_vif.wdata[0] && w_edge < 0)
      w_edge = env.cycle;
  endfunction

  // Header of the frame leaving in edge h. The frame of crossing B1 + j, with B1 the boundary
  // that the BCR makes, leaves 105 cycles after its T0.
  function void header_seen(longint h, bit [15:0] header);
    longint since;
    int     j;
    bit     in_new;
    bit     expect_empty;
    if (!active || bcr_edge < 0 || h < bcr_edge + 1 + 105) return;
    since = h - (bcr_edge + 1 + 105);
    if (since % 15 != 0) begin
      frame_error($sformatf("header %04x in edge %0d, off the crossing grid of the BCR", header, h
                  ));
      return;
    end
    j = int'(since / 15);
    if (j >= WINDOW) return;
    in_new = j >= commit_crossing;
    expect_empty = in_new && new_empty(j % ORBIT);
    if (header[15:4] != 12'(j % ORBIT) || header[3] || header[1] != expect_empty ||
        header[0] != (j == commit_crossing))
      frame_error($sformatf(
                  "frame %0d crossings after the BCR boundary: header %04x, expected crossing %0d, valid, empty %0d, commit %0d",
                  j,
                  header,
                  j % ORBIT,
                  expect_empty,
                  j == commit_crossing
                  ));
    if (in_new) new_frames++;
    else old_frames++;
    if (header[0]) commit_flags++;
    if (header[1]) empty_flags++;
  endfunction

  function void frame_error(string what);
    frame_errors++;
    if (frame_errors <= 5) problem($sformatf("round %0d: %s", offset, what));
  endfunction

  task write_new_settings();
    eb_axil_txn t;
    program_channels();
    for (int w = 0; w * 32 < ORBIT; w++) begin
      bit [31:0] word = '0;
      for (int b = 0; b < 32; b++) if (32 * w + b < ORBIT) word[b] = new_empty(32 * w + b);
      void'(env.axil.post_write(REG_BUNCH_PATTERN + 16'(4 * w), word));
    end
    void'(env.axil.post_write(REG_SET_LIMITS, limits_word(3, 6, 0)));
    t = env.axil.post_write(REG_READOUT_CONFIG, READOUT_NEW);
    while (!t.done) env.wait_cycles(1);
  endtask

  // COMMIT writes of 0 change nothing and time the handshake
  task measure_latency();
    int seen[$];
    knobs.axil_stagger = 0;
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
    if (seen[1] != latency || seen[2] != latency || latency < 0 || latency > 5)
      fail($sformatf(
           "COMMIT handshakes %0d, %0d and %0d edges after AWVALID and WVALID rose, expected one value of 0 to 5",
           seen[0],
           seen[1],
           seen[2]
           ));
  endtask

  // Posts the COMMIT write and requests the BCR so that the handshake lands offset edges from
  // the BCR, which falls in phase BCR_PHASE of a free-running crossing
  task bcr_and_commit();
    eb_axil_txn commit_txn;
    int         bcr_at = 6;
    int         write_at = bcr_at + offset - latency;
    int         last = write_at > bcr_at ? write_at : bcr_at;
    longint     start;
    do
      env.wait_cycles(1);
    while ((env.fe.next_phase() + bcr_at) % 15 != BCR_PHASE || env.fe.next_crossing() > ORBIT - 4);
    start = env.cycle;
    for (int i = 0; i <= last; i++) begin
      if (i == write_at) commit_txn = env.axil.post_write(REG_COMMIT, 1);
      if (i == bcr_at - 3) accept();
      if (i == bcr_at) env.strobes.request(STROBE_BCR);
      env.wait_cycles(1);
    end
    while (!commit_txn.done) env.wait_cycles(1);
    knobs.axil_stagger = 1;

    // the case must really have happened, or the round proves nothing
    if (bcr_edge != start + bcr_at + 1)
      fail($sformatf(
           "round %0d: BCR seen in edge %0d, driven for %0d", offset, bcr_edge, start + bcr_at + 1
           ));
    if (aw_edge != bcr_edge + offset || w_edge != bcr_edge + offset ||
        commit_txn.aw_cycle != aw_edge || commit_txn.w_cycle != w_edge)
      fail($sformatf(
           "round %0d: COMMIT handshake AW in edge %0d, W in %0d (master %0d, %0d), BCR in %0d, wanted BCR plus %0d",
           offset,
           aw_edge,
           w_edge,
           commit_txn.aw_cycle,
           commit_txn.w_cycle,
           bcr_edge,
           offset
           ));
  endtask

  task accept_at(longint when);
    if (env.cycle < when - 1) env.wait_cycles(int'(when - 1 - env.cycle));
    accept();
    check_stop();
  endtask

  // Each round starts from its own reset. The COMMIT handshake lands in the edge before the
  // first BCR (commit at the BCR boundary B1), in the edge of the BCR or in the one after it
  // (commit one orbit later, at B2).
  task one_round(int k);
    longint    t0;
    bit [31:0] value;
    offset = k;
    commit_crossing = k < 0 ? 0 : ORBIT;
    bcr_edge = -1;
    aw_edge = -1;
    w_edge = -1;
    old_frames = 0;
    new_frames = 0;
    commit_flags = 0;
    empty_flags = 0;
    frame_errors = 0;

    env.wait_axil_idle();
    env.reset(6);
    knobs.pulse_per_mille = 20;
    knobs.axil_stagger = 1;
    write_new_settings();
    active = 1;
    measure_latency();
    bcr_and_commit();
    t0 = bcr_edge + 1;

    // accepts around both boundaries, and the pending flag in between
    accept_at(t0 + 15 * 1 + 7);
    accept_at(t0 + 15 * 40 + 7);
    env.read(REG_COMMIT, value);
    if (value[0] != (k >= 0))
      problem($sformatf(
              "round %0d: COMMIT read %08x 40 crossings after the BCR, pending %0d expected",
              k,
              value,
              k >= 0
              ));
    accept_at(t0 + 15 * (ORBIT - 2) + 7);
    accept_at(t0 + 15 * ORBIT + 7);
    accept_at(t0 + 15 * (ORBIT + 1) + 7);
    accept_at(t0 + 15 * (ORBIT + 20) + 7);
    accept_at(t0 + 15 * WINDOW + 105 + 15);
    knobs.pulse_per_mille = 0;
    drain();
    active = 0;

    if (old_frames != commit_crossing || new_frames != WINDOW - commit_crossing)
      problem($sformatf(
              "round %0d: %0d frames seen before the commit boundary and %0d from it, expected %0d and %0d",
              k,
              old_frames,
              new_frames,
              commit_crossing,
              WINDOW - commit_crossing
              ));
    if (commit_flags != 1)
      problem($sformatf("round %0d: %0d frames with the commit flag, expected 1", k, commit_flags));
    $display(
        "%s round %0d: BCR in edge %0d (phase %0d), COMMIT handshake in edge %0d (%0d edges after AWVALID), commit expected %0d crossings after the BCR boundary; %0d frames before it and %0d from it checked, %0d with the commit flag, %0d with the empty flag, %0d events so far, %0d mismatches so far",
        name, k, bcr_edge, BCR_PHASE, w_edge, latency, commit_crossing, old_frames, new_frames,
        commit_flags, empty_flags, env.sb.stat(STAT_EVENTS), env.sb.mismatches());
  endtask
endclass

function automatic eb_test_base create_commit_bcr_test(string name, eb_env env);
  eb_test_commit_first_bcr commit_first_bcr;
  case (name)
    "commit_first_bcr": begin
      commit_first_bcr = new(env);
      return commit_first_bcr;
    end
    default: return null;
  endcase
endfunction
