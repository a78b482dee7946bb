// One-cycle reset pulses with a write, a read and accepts right behind them

class eb_test_reset_pulse extends eb_test_base;
  int pulses_checked;

  function new(eb_env env);
    super.new(env, "reset_pulse");
    min_events = 2;
  endfunction

  task restart();
    program_globals();
    program_channels();
    commit();
    synchronize();
    wait_lock();
  endtask

  task expect_port(string what, longint at, bit seen, bit expected);
    if (seen != expected)
      fail($sformatf(
           "reset pulse in cycle %0d: %s in cycle t + %0d, expected %0d seen %0d",
           at,
           what,
           env.cycle - at,
           expected,
           seen
           ));
  endtask

  task expect_closed(longint at);
    expect_port("ports closed (model)", at, env.seen_closed, 1);
    if (env.seen_transfer != 0)
      fail($sformatf(
           "reset pulse in cycle %0d: AWREADY WREADY ARREADY BVALID RVALID TVALID %06b in cycle t + %0d, all low while closed",
           at,
           env.seen_transfer,
           env.cycle - at
           ));
  endtask

  // Variant 0 and 3 force an accept into t + 1, 1 and 3 into t + 2, and 2 and 3 request one
  // for the first open cycle. Odd variants also hold a write and a read response at the pulse.
  task pulse(int variant);
    eb_axil_txn        held_write;
    eb_axil_txn        held_read;
    eb_axil_txn        write;
    eb_axil_txn        read;
    bit         [31:0] value;
    longint            t;
    int                waited;
    int                events_before;
    bit                late_accept = variant >= 2;

    // irq high from a BCR phase error
    env.write(REG_IRQ_ENABLE, 32'h3);
    do env.wait_cycles(1); while (eb_model_phase(env.sb.model) != 3);
    env.strobes.request(STROBE_BCR);
    env.wait_cycles(12);
    if (!env.seen_irq) fail("irq did not rise after a BCR phase error");

    // an event held at its first beat and a second accept queued behind it
    env.sink.stalled = 1;
    accept();
    env.wait_cycles(20);
    accept();
    waited = 0;
    while (!env.seen_transfer[0] && waited < 5000) begin
      env.wait_cycles(1);
      waited++;
      check_stop();
    end
    if (!env.seen_transfer[0]) fail("no event waiting at TREADY low before the pulse");

    if (variant % 2) begin
      knobs.bready_per_cent = 0;
      knobs.rready_per_cent = 0;
      held_write = env.axil.post_write(REG_VETO, 32'h1);
      held_read = env.axil.post_read(REG_ID);
      waited = 0;
      while ((env.seen_transfer & 6) != 6 && waited < 100) begin
        env.wait_cycles(1);
        waited++;
      end
      if ((env.seen_transfer & 6) != 6) fail("BVALID and RVALID not both held before the pulse");
    end

    // rst_n low in a phase-14 cycle, so that t + 1 carries a frame header
    do env.wait_cycles(1); while (eb_model_phase(env.sb.model) != 13);
    events_before = env.events.event_count;
    knobs.bready_per_cent = 100;
    knobs.rready_per_cent = 100;
    knobs.tready_per_cent = 100;
    env.sink.stalled = 0;
    env.reset_edges = 1;

    env.wait_cycles(1);
    t = env.cycle;
    if (env.last_low_cycle != t)
      fail($sformatf("rst_n low in %0d, expected %0d", env.last_low_cycle, t));
    if (variant % 2 && !(held_write.aborted && held_read.aborted))
      fail("the held responses were not cut off by the pulse");
    expect_closed(t);
    expect_port("irq (units not yet reset)", t, env.seen_irq, 1);
    knobs.axil_stagger = 0;
    write = env.axil.post_write(REG_IRQ_ENABLE, 32'h55);
    read = env.axil.post_read(REG_ORBIT_LENGTH);
    if (variant == 0 || variant == 3) env.strobes.forced = STROBE_L1A;

    env.wait_cycles(1);
    expect_closed(t);
    expect_port("irq (units not yet reset)", t, env.seen_irq, 1);
    expect_port("m_lane_sof (header of the running units)", t, env.seen_lane_sof, 1);
    if (variant == 1 || variant == 3) env.strobes.forced = STROBE_L1A;

    env.wait_cycles(1);
    expect_closed(t);
    expect_port("irq (units not yet reset)", t, env.seen_irq, 1);
    if (late_accept) env.strobes.request(STROBE_L1A);

    // first cycle after reset, then zero lanes up to the header at T0(1)
    env.wait_cycles(1);
    expect_port("ports closed (model)", t, env.seen_closed, 0);
    expect_port("busy", t, env.seen_busy, 1);
    expect_port("irq", t, env.seen_irq, 0);
    if (late_accept && env.last_l1a_cycle != t + 3)
      fail($sformatf(
           "accept driven in %0d, not in the first cycle after reset %0d", env.last_l1a_cycle, t + 3
           ));
    for (int k = 3; k < 18; k++) begin
      if (k > 3) env.wait_cycles(1);
      expect_port("lanes zero", t, env.seen_lanes_zero, 1);
      expect_port("m_lane_sof", t, env.seen_lane_sof, 0);
    end
    env.wait_cycles(1);
    expect_port("m_lane_sof (header at T0(1))", t, env.seen_lane_sof, 1);

    // the write posted in the pulse lands once the ports open
    while (!write.done || !read.done) begin
      env.wait_cycles(1);
      check_stop();
    end
    if (write.aborted || read.aborted) fail("the write or read posted in the pulse was aborted");
    if (write.aw_cycle < t + 3 || write.w_cycle < t + 3 || read.ar_cycle < t + 3)
      fail($sformatf(
           "handshake while closed: AW %0d W %0d AR %0d, open from %0d",
           write.aw_cycle,
           write.w_cycle,
           read.ar_cycle,
           t + 3
           ));
    if (write.response != 0)
      fail($sformatf("BRESP %0d for the write after the pulse", write.response));
    env.read(REG_IRQ_ENABLE, value);
    if (value != 32'h55)
      fail($sformatf("IRQ_ENABLE read %08x after the pulse, written 00000055", value));
    knobs.axil_stagger = 1;

    // an accept in a closed cycle leaves nothing, one in the first open cycle one event
    waited = 0;
    while ((eb_model_events_pending(
        env.sb.model
    ) > 0 || (late_accept && env.events.event_count == events_before)) && waited < 400) begin
      run_crossings(1);
      waited++;
    end
    run_crossings(100);
    if (env.events.event_count - events_before != int'(late_accept))
      fail($sformatf(
           "%0d events after the pulse, expected %0d",
           env.events.event_count - events_before,
           late_accept
           ));
    pulses_checked++;
    env.write(REG_IRQ_ENABLE, 32'h0);
    restart();
  endtask

  virtual task body();
    knobs.pulse_per_mille = 10;
    run_crossings(20);
    for (int variant = 0; variant < 4; variant++) pulse(variant);
    knobs.pulse_per_mille = 0;
    run_crossings(10);
    if (pulses_checked != 4) fail($sformatf("%0d of 4 pulses checked", pulses_checked));
  endtask
endclass

function automatic eb_test_base create_reset_test(string name, eb_env env);
  eb_test_reset_pulse reset_pulse;
  case (name)
    "reset_pulse": begin
      reset_pulse = new(env);
      return reset_pulse;
    end
    default: return null;
  endcase
endfunction
