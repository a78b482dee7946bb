// Environment: samples every agent on the rising edge and drives on the falling edge

typedef class eb_test_base;

class eb_env;
  eb_knobs           knobs;
  virtual eb_port_if port;
  virtual eb_axil_if axil_vif;
  virtual eb_axis_if axis_vif;
  eb_scoreboard      sb;
  eb_coverage        cov;
  eb_frontend        fe;
  eb_strobe_driver   strobes;
  eb_axil_master     axil;
  eb_axis_sink       sink;
  eb_frame_monitor   frames;
  eb_event_monitor   events;
  eb_test_base       test;

  longint            cycle;
  event              sampled;
  int                reset_edges;
  int                closed_left;
  bit                bcr_since_reset;
  longint            last_progress;
  int                last_completed;
  longint            last_beats;
  string             stop_reason;

  // ports as sampled on the latest edge
  bit                seen_closed;
  int                seen_transfer;  // awready wready arready bvalid rvalid tvalid, bits 5 to 0
  bit                seen_lanes_zero;
  bit                seen_lane_sof;
  bit                seen_busy;
  bit                seen_irq;
  longint            last_low_cycle;
  longint            last_l1a_cycle;
  longint            closed_edges;
  int                busy_expected;
  int                busy_falls_checked;

  function new(eb_knobs knobs, virtual eb_port_if port, virtual eb_axil_if axil_vif,
               virtual eb_axis_if axis_vif);
    this.knobs = knobs;
    this.port = port;
    this.axil_vif = axil_vif;
    this.axis_vif = axis_vif;
    sb = new(knobs.num_slices, knobs.print_limit);
    eb_model_set_option(sb.model, OPT_VERBOSE, knobs.verbose);
    cov = new;
    fe = new(knobs);
    strobes = new(knobs);
    axil = new(axil_vif, knobs, sb, cov);
    events = new(sb, cov);
    sink = new(axis_vif, knobs, sb, events);
    frames = new(port, sb, cov, knobs.num_slices);
    foreach (fe.lanes[s]) cov.sample_lane(fe.lanes[s].skew);
    reset_edges = 4;
  endfunction

  function void init_signals();
    port.rst_n = 0;
    closed_left = 2;
    port.lane_data = '0;
    port.bcr_strobe = 0;
    port.ecr_strobe = 0;
    port.l1a_strobe = 0;
    port.tp_request = 0;
    axil_vif.awvalid = 0;
    axil_vif.wvalid = 0;
    axil_vif.arvalid = 0;
    axil_vif.bready = 0;
    axil_vif.rready = 0;
    axil_vif.awaddr = '0;
    axil_vif.wdata = '0;
    axil_vif.wstrb = '0;
    axil_vif.araddr = '0;
    axis_vif.tready = 0;
  endfunction

  function int strobes_now();
    return (port.bcr_strobe ? STROBE_BCR : 0) | (port.ecr_strobe ? STROBE_ECR : 0) |
        (port.l1a_strobe ? STROBE_L1A : 0) | (port.tp_request ? STROBE_TP : 0);
  endfunction

  function void check_closed_ports();
    closed_edges++;
    if (axil_vif.awready !== 0 || axil_vif.wready !== 0 || axil_vif.arready !== 0 ||
        axil_vif.bvalid !== 0 || axil_vif.rvalid !== 0)
      sb.error("ports closed by the reset", "AXI ready and valid outputs low", $sformatf(
               "awready %b wready %b arready %b bvalid %b rvalid %b",
               axil_vif.awready,
               axil_vif.wready,
               axil_vif.arready,
               axil_vif.bvalid,
               axil_vif.rvalid
               ));
    if (axis_vif.tvalid !== 0)
      sb.error("ports closed by the reset", "TVALID low", $sformatf("%b", axis_vif.tvalid));
  endfunction

  function void sample ();
    bit closed;
    cycle++;
    sb.step(port.rst_n, strobes_now(), port.lane_data);
    if (knobs.verbose && strobes_now() != 0)
      $display(
          "@%0d strobes %b (bcr ecr l1a tp = 1 2 4 8) at crossing %0d phase %0d seq %0d",
          cycle,
          4'(strobes_now()),
          eb_model_crossing(
              sb.model
          ),
          eb_model_phase(
              sb.model
          ),
          eb_model_seq(
              sb.model
          )
      );
    closed = eb_model_ports_closed(sb.model) != 0;
    if (closed) check_closed_ports();
    seen_closed = closed;
    seen_transfer = {
      26'b0,
      axil_vif.awready === 1'b1,
      axil_vif.wready === 1'b1,
      axil_vif.arready === 1'b1,
      axil_vif.bvalid === 1'b1,
      axil_vif.rvalid === 1'b1,
      axis_vif.tvalid === 1'b1
    };
    seen_lanes_zero = port.tower_data === '0 && port.jet_data === '0 && port.object_data === '0;
    seen_lane_sof = port.lane_sof === 1'b1;
    seen_busy = port.busy === 1'b1;
    seen_irq = port.irq === 1'b1;
    if (port.rst_n !== 1'b1) last_low_cycle = cycle;
    if (port.l1a_strobe === 1'b1) last_l1a_cycle = cycle;
    if (eb_model_tp_fire(sb.model) >= 0 && port.tp_fire !== 1'(eb_model_tp_fire(sb.model)))
      sb.error("tp_fire", $sformatf("%0d", eb_model_tp_fire(sb.model)), $sformatf("%b", port.tp_fire
               ));
    if (eb_model_irq(sb.model) >= 0 && port.irq !== 1'(eb_model_irq(sb.model)))
      sb.error("irq, the OR of the enabled sticky flags", $sformatf("%0d", eb_model_irq(sb.model)),
               $sformatf("%b", port.irq));
    busy_expected = eb_model_busy(sb.model);
    if (busy_expected == 1 && port.busy !== 1)
      sb.error($sformatf(
               "busy in reset or before its fall after reset (crossing seq %0d, fall on edge %0d)",
               eb_model_seq(
                   sb.model
               ),
               eb_model_busy_fall(
                   sb.model
               )
               ), "1", $sformatf("%b", port.busy));
    if (busy_expected == 0) begin
      busy_falls_checked++;
      if (port.busy !== 0)
        sb.error($sformatf(
                 "busy on the edge of its fall after reset, T0(%0d) + 95, with the readout empty",
                 eb_model_busy_crossing(
                     sb.model
                 )
                 ), "0", $sformatf("%b", port.busy));
    end
    eb_model_busy_seen(sb.model, port.busy === 1'b1 ? 1 : port.busy === 1'b0 ? 0 : -1);
    frames.sample();
    axil.sample(cycle, closed);
    sink.sample(cycle, closed);
    if (closed) sink.reset();

    // watchdog
    if (axil.completed != last_completed || sink.beat_count != last_beats ||
        (!axil.busy() && (eb_model_events_pending(
            sb.model
        ) == 0 || sink.stalled || knobs.tready_per_cent == 0)) || closed) begin
      last_progress = cycle;
      last_completed = axil.completed;
      last_beats = sink.beat_count;
    end else if (cycle - last_progress > knobs.watchdog) begin
      stop_reason = $sformatf(
          "no progress for %0d cycles (AXI %s, %0d events pending)",
          knobs.watchdog,
          axil.busy() ? "busy" : "idle",
          eb_model_events_pending(
              sb.model
          )
      );
      if (test != null) test.fail(stop_reason);
      $display("FAIL %s: %s", knobs.test_name, stop_reason);
      $fatal(1, "watchdog");
    end
    ->sampled;
  endfunction

  function void drive();
    int s;
    bit rst_n = 1;
    bit open;
    if (reset_edges > 0) begin
      rst_n = 0;
      reset_edges--;
    end
    if (!rst_n) closed_left = 3;
    open = closed_left == 0;
    if (closed_left > 0) closed_left--;

    // transfers in flight die with a reset; ones posted during it start after it
    if (!rst_n && port.rst_n) axil.abort();
    port.rst_n = rst_n;

    // the front end starts with the units, and only forced strobes reach closed ports
    if (!open) begin
      fe.stop();
      bcr_since_reset = 0;
      port.lane_data  = '0;
    end else begin
      fe.step();
      port.lane_data = fe.words();
    end
    s = strobes.next(open);
    port.bcr_strobe = (s & STROBE_BCR) != 0;
    port.ecr_strobe = (s & STROBE_ECR) != 0;
    port.l1a_strobe = (s & STROBE_L1A) != 0;
    port.tp_request = (s & STROBE_TP) != 0;
    if (open && (s & STROBE_BCR)) begin
      if (knobs.follow_bcr == 2 || (knobs.follow_bcr == 1 && !bcr_since_reset)) fe.realign_next = 1;
      bcr_since_reset = 1;
    end
    axil.drive(rst_n);
    sink.drive();
  endfunction

  // Test helpers
  task wait_cycles(int n);
    repeat (n) @(sampled);
  endtask

  task reset(int edges);
    reset_edges = edges;
    wait_cycles(edges + 1);
  endtask

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb = 4'hF);
    eb_axil_txn t = axil.post_write(addr, data, strb);
    while (!t.done) @(sampled);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    eb_axil_txn t = axil.post_read(addr);
    while (!t.done) @(sampled);
    data = t.rdata;
  endtask

  task wait_axil_idle();
    while (axil.busy()) @(sampled);
  endtask

  // wait until the front end shows a given crossing and phase for the next edge
  task wait_front_end(int crossing, int phase);
    do @(sampled); while (!(fe.next_crossing() == crossing && fe.next_phase() == phase));
  endtask
endclass
