// Windows that start just before, at and just after the first crossing written after reset

// Each round resets the block and sends three accepts whose oldest rows are crossings -1, 0
// and 1 of the new index, so only the first is lost. The first BCR comes before them in some
// rounds. One in a phase other than 14 cuts its crossing short, which still counts in the
// index, and one in phase 0 leaves a crossing of one cycle.
class eb_test_lost_first extends eb_test_base;
  localparam int RESET_ORBIT = 3564;
  localparam int NO_BCR = -1;
  localparam bit [31:0] RESET_READOUT = 32'h0000_2825;  // window 5, pre 2, latency 40

  int rounds_done;

  function new(eb_env env);
    super.new(env, "lost_first");
    min_events = 18;
  endfunction

  virtual task body();
    knobs.accepts_on = 0;
    knobs.tready_per_cent = 100;
    round(NO_BCR, 0, 0);
    round(20, 14, 0);
    round(20, 6, 0);
    round(25, 0, 0);
    round(26, 10, 32'h0000_1E02);  // window 2, pre 0, latency 30 from the BCR boundary
    round(22, 3, 32'h0000_1813);  // window 3, pre 1, latency 24
    if (rounds_done != 6) fail($sformatf("%0d of 6 rounds done", rounds_done));
  endtask

  function longint seq_now();
    return eb_model_seq(env.sb.model);
  endfunction

  function int phase_now();
    return eb_model_phase(env.sb.model);
  endfunction

  // returns on the edge in which the model shows phase p of crossing seq s
  task wait_model(longint s, int p);
    while (!(seq_now() == s && phase_now() == p)) begin
      if (seq_now() > s) begin
        fail($sformatf("crossing seq %0d phase %0d already passed", s, p));
        return;
      end
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // a request made on one edge is sampled on the next
  task strobe_at(int strobe, longint s, int p);
    if (p == 0) wait_model(s - 1, 14);
    else wait_model(s, p - 1);
    env.strobes.request(strobe);
    env.wait_cycles(1);
    if (seq_now() != s || phase_now() != p)
      fail($sformatf(
           "strobe %0d sampled in crossing seq %0d phase %0d, expected %0d phase %0d",
           strobe,
           seq_now(),
           phase_now(),
           s,
           p
           ));
  endtask

  task round(int bcr_seq, int bcr_phase, bit [31:0] readout);
    bit [31:0] settings = readout == 0 ? RESET_READOUT : readout;
    int window = int'(settings[2:0]);
    int pre = int'(settings[6:4]);
    int latency = int'(settings[14:8]);
    longint first = latency + pre - 1;

    drain();
    env.events.keep_events = 1;
    env.events.events.delete();
    knobs.orbit_length = RESET_ORBIT;
    env.fe.orbit_length = RESET_ORBIT;

    // posted in reset, so the commit waits for the first BCR boundary after the clear
    env.reset_edges = 4;
    env.wait_cycles(1);
    if (readout != 0) begin
      void'(env.axil.post_write(REG_READOUT_CONFIG, readout));
      void'(env.axil.post_write(REG_COMMIT, 1));
    end
    while (eb_model_ports_closed(env.sb.model) || seq_now() != 0) env.wait_cycles(1);

    if (bcr_seq != NO_BCR) begin
      strobe_at(STROBE_BCR, bcr_seq, bcr_phase);
      env.wait_cycles(1);
      if (seq_now() != bcr_seq + 1 || phase_now() != 0 || eb_model_crossing(env.sb.model) != 0)
        fail($sformatf(
             "after the BCR in crossing seq %0d phase %0d the model shows seq %0d phase %0d crossing %0d",
             bcr_seq,
             bcr_phase,
             seq_now(),
             phase_now(),
             eb_model_crossing(
                 env.sb.model
             )
             ));
    end
    for (int k = 0; k < 3; k++) strobe_at(STROBE_L1A, first + k, 7);
    drain();
    check_events(bcr_seq, bcr_phase, first, window, pre, latency);
    rounds_done++;
  endtask

  // the scoreboard compares every event with the model, and this checks the flags and fields
  // that the round is about
  function void check_events(int bcr_seq, int bcr_phase, longint first, int window, int pre,
                             int latency);
    string round_name = "no BCR";
    if (bcr_seq != NO_BCR)
      round_name = $sformatf("BCR in crossing seq %0d phase %0d", bcr_seq, bcr_phase);
    if (env.events.events.size() != 3) begin
      fail($sformatf("%s: %0d events for 3 accepts", round_name, env.events.events.size()));
      return;
    end
    foreach (env.events.events[k]) begin
      bit [63:0] header = env.events.events[k].beats[1];
      int oldest = int'(first) + k - latency - pre;
      bit lost = oldest < 0;
      int central = (int'(first) + k - latency + 4096) % 4096;
      int beats = env.events.events[k].beats.size();
      if (int'(header[55:53]) != window || int'(header[52:50]) != pre ||
          int'(header[47:40]) != latency)
        fail($sformatf(
             "%s: event with oldest row %0d has window %0d, pre %0d, latency %0d, expected %0d, %0d, %0d",
             round_name,
             oldest,
             header[55:53],
             header[52:50],
             header[47:40],
             window,
             pre,
             latency
             ));
      else if (header[33] != lost || header[37] != lost)
        fail($sformatf(
             "%s: event with oldest row %0d has flags %02x, expected data lost and empty %0d",
             round_name,
             oldest,
             header[39:32],
             lost
             ));
      else if (!lost && (int'(header[27:16]) != central || beats <= 3))
        fail($sformatf(
             "%s: event with oldest row %0d has central index %0d and %0d beats, expected %0d and records",
             round_name,
             oldest,
             header[27:16],
             beats,
             central
             ));
    end
    $display("%s %s: events with oldest rows %0d to %0d checked, %0d mismatches so far", name,
             round_name, int'(first) - latency - pre, int'(first) + 2 - latency - pre,
             env.sb.mismatches());
  endfunction
endclass

function automatic eb_test_base create_lost_first_test(string name, eb_env env);
  eb_test_lost_first lost_first;
  case (name)
    "lost_first": begin
      lost_first = new(env);
      return lost_first;
    end
    default: return null;
  endcase
endfunction
