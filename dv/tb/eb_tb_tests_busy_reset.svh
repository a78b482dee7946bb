// The cycle in which busy falls after reset

// Each round resets the block, places the first BCR and then watches busy on every edge from
// the first cycle after reset until well after its fall. The 128th counted crossing is index
// 127, or index 128 when the first BCR cut one of the crossings 0 to 127 short, and busy must
// fall in cycle T0(n) + 95 of it. No accept waits at the fall, so no other rule holds busy.
class eb_test_busy_reset extends eb_test_base;
  localparam int RESET_ORBIT = 3564;
  localparam int NO_BCR = -1;
  localparam int COUNTED = 128;
  localparam int FALL = 95;
  localparam int WATCH_AFTER = 30;
  localparam int LATE_LIMIT = 600;
  localparam int LOAD_ACCEPTS = 36;

  int     rounds_done;
  int     rounds_planned;
  int     rounds_wrong;
  string  first_wrong;
  longint watch_from;
  longint first_low;
  longint high_after_low;

  function new(eb_env env);
    super.new(env, "busy_reset");
    min_events = 2;
    eb_model_status_enable(env.sb.model, 0, 1);
  endfunction

  virtual task body();
    knobs.accepts_on = 0;
    knobs.tready_per_cent = 100;

    // quiet readout
    round("no BCR", 4, NO_BCR, 0);
    round("BCR in the first cycle after reset", 1, 0, 0);
    round("BCR in phase 14", 4, 20, 14);
    round("BCR in phase 6", 4, 20, 6);
    round("BCR in phase 0", 2, 126, 0);
    round("BCR in phase 13 of index 127", 3, 127, 13);
    round("BCR in phase 14 of index 127", 5, 127, 14);
    round("BCR in phase 2 of index 128", 4, 128, 2);

    // reset with the readout loaded, and once more before the fall
    round("reset in traffic, no BCR", 1, NO_BCR, 0, 1);
    round("reset in traffic, BCR in phase 9", 5, 40, 9, 1, 1);
    round("second reset before the fall, BCR in phase 3", 3, 30, 3, 0, 0, 1);
    round("second reset before the fall, BCR in phase 14", 1, 30, 14, 1, 1, 1);

    if (rounds_wrong > 0)
      fail($sformatf(
           "busy fell in the wrong cycle in %0d of %0d rounds, first: %s",
           rounds_wrong,
           rounds_planned,
           first_wrong
           ));
    if (rounds_done != rounds_planned)
      fail($sformatf("%0d of %0d rounds done", rounds_done, rounds_planned));
    if (env.busy_falls_checked < rounds_planned)
      fail($sformatf(
           "busy checked low on %0d fall edges, at least %0d expected",
           env.busy_falls_checked,
           rounds_planned
           ));
    $display(
        "%s: %0d rounds, busy low checked on %0d fall edges, model compared busy on %0d edges high by the readout rules and %0d low",
        name, rounds_done, env.busy_falls_checked, eb_model_status_stat(
        env.sb.model, STATUS_BUSY_HIGH), eb_model_status_stat(env.sb.model, STATUS_BUSY_LOW));
    if (eb_model_status_stat(env.sb.model, STATUS_BUSY_LOW) == 0)
      fail("the model compared busy low on no edge");
  endtask

  function longint seq_now();
    return eb_model_seq(env.sb.model);
  endfunction

  function int phase_now();
    return eb_model_phase(env.sb.model);
  endfunction

  // one edge, with busy as the port showed it on that edge
  task step();
    env.wait_cycles(1);
    check_stop();
    watch();
  endtask

  function void watch();
    if (watch_from < 0 || env.cycle < watch_from) return;
    if (!env.seen_busy && first_low < 0) first_low = env.cycle;
    if (env.seen_busy && first_low >= 0 && high_after_low < 0) high_after_low = env.cycle;
  endfunction

  task wait_model(longint s, int p);
    while (!(seq_now() == s && phase_now() == p)) begin
      if (seq_now() > s) begin
        fail($sformatf("crossing seq %0d phase %0d already passed", s, p));
        return;
      end
      step();
    end
  endtask

  // a request made on one edge is sampled on the next
  task strobe_at(int strobe, longint s, int p);
    if (p == 0) wait_model(s - 1, 14);
    else wait_model(s, p - 1);
    env.strobes.request(strobe);
    step();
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

  // stream held, output stage, descriptor slots and queue full and a run open
  task load_readout();
    env.sink.stalled = 1;
    eb_model_set_option(env.sb.model, OPT_STALL, 1);
    repeat (LOAD_ACCEPTS) begin
      accept();
      run_crossings(3);
    end
    if (!env.seen_busy) fail("busy low with the readout loaded before the reset");
  endtask

  // Reset, and return on the first edge after it. A BCR requested while the ports are closed
  // is sampled on that edge, phase 0 of crossing 0.
  task restart(int length, bit bcr_first);
    knobs.orbit_length = RESET_ORBIT;
    env.fe.orbit_length = RESET_ORBIT;
    env.reset_edges = length;
    env.wait_cycles(1);
    env.sink.stalled = 0;
    eb_model_set_option(env.sb.model, OPT_STALL, 0);
    if (bcr_first) env.strobes.request(STROBE_BCR);
    watch_from = -1;
    while (eb_model_ports_closed(env.sb.model) || seq_now() != 0) step();
    if (phase_now() != 0 || eb_model_t0(env.sb.model, 0) != env.cycle)
      fail($sformatf(
           "first cycle after reset %0d shows phase %0d, T0(0) %0d",
           env.cycle,
           phase_now(),
           eb_model_t0(
               env.sb.model, 0
           )
           ));
    watch_from = env.cycle;
    first_low = -1;
    high_after_low = -1;
    watch();
  endtask

  task round(string label, int reset_length, int bcr_seq, int bcr_phase, bit loaded = 0,
             bit accepts_after = 0, bit reset_twice = 0);
    bit     cut = bcr_seq != NO_BCR && bcr_seq < COUNTED && bcr_phase != 14;
    longint counted = cut ? COUNTED : COUNTED - 1;
    bit     bcr_first = bcr_seq == 0 && bcr_phase == 0;
    longint t0;
    longint fall;
    string  stimulus;
    string  seen;

    rounds_planned++;
    stimulus =
        $sformatf("%s, reset of %0d cycle%s", label, reset_length, reset_length == 1 ? "" : "s");
    if (reset_twice) stimulus = {stimulus, " in index 60 after a reset of 2 cycles"};
    if (loaded) stimulus = {stimulus, ", readout loaded"};
    if (accepts_after) stimulus = {stimulus, ", accepts at index 60 and 62"};

    if (loaded) load_readout();
    else drain();
    if (reset_twice) begin
      restart(2, 0);
      wait_model(60, 7);
    end
    restart(reset_length, bcr_first);

    if (bcr_seq != NO_BCR && !bcr_first) strobe_at(STROBE_BCR, bcr_seq, bcr_phase);
    if (bcr_seq != NO_BCR) begin
      step();
      if (eb_model_crossing(env.sb.model) != 0 || phase_now() != 0 || seq_now() != bcr_seq + 1)
        fail($sformatf(
             "%s: after the BCR the model shows seq %0d phase %0d crossing %0d",
             stimulus,
             seq_now(),
             phase_now(),
             eb_model_crossing(
                 env.sb.model
             )
             ));
    end
    if (accepts_after) begin
      strobe_at(STROBE_L1A, 60, 5);
      strobe_at(STROBE_L1A, 62, 11);
    end
    while (seq_now() < COUNTED) step();

    // the model must count the crossings as the round does
    t0   = eb_model_t0(env.sb.model, counted);
    fall = t0 + FALL;
    if (eb_model_busy_crossing(env.sb.model) != counted || eb_model_busy_fall(env.sb.model) != fall)
      fail($sformatf(
           "%s: the model counts crossing %0d with the fall in cycle %0d, expected %0d and %0d",
           stimulus,
           eb_model_busy_crossing(
               env.sb.model
           ),
           eb_model_busy_fall(
               env.sb.model
           ),
           counted,
           fall
           ));

    while (env.cycle < fall + WATCH_AFTER || (first_low < 0 && env.cycle < fall + LATE_LIMIT))
      step();
    seen = first_low < 0 ? "none" :
        $sformatf("cycle %0d, T0(%0d) + %0d", first_low, counted, first_low - t0);
    if (high_after_low >= 0) seen = {seen, $sformatf(", high again in %0d", high_after_low)};
    $display("%s %s: busy expected low from cycle %0d, T0(%0d) + %0d, seen low first in %s", name,
             stimulus, fall, counted, FALL, seen);
    if (first_low != fall || high_after_low >= 0) begin
      if (rounds_wrong == 0)
        first_wrong = $sformatf(
            "%s: expected low from T0(%0d) + %0d, seen low first in %s",
            stimulus,
            counted,
            FALL,
            seen
        );
      rounds_wrong++;
    end
    rounds_done++;
  endtask
endclass

function automatic eb_test_base create_busy_reset_test(string name, eb_env env);
  eb_test_busy_reset busy_reset;
  case (name)
    "busy_reset": begin
      busy_reset = new(env);
      return busy_reset;
    end
    default: return null;
  endcase
endfunction
