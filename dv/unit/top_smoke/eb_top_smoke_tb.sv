// Smoke test of eb_top: reset, lane lock, one pulsed channel through the frames and events
`include "eb_defs.vh"

// The gate-level run puts a wrapper of the netlist in place of the RTL top.
`ifndef EB_TOP_MODULE
`define EB_TOP_MODULE eb_top
`endif

module eb_top_smoke_tb #(
    parameter int NUM_SLICES = 16
);

  localparam int PHASES = `EB_PHASES;
  localparam int CHANNELS = NUM_SLICES * PHASES;
  localparam int TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam int JET_LANES = NUM_SLICES / 4;
  localparam int OBJECT_LANES = NUM_SLICES / 4;
  localparam int LANES = TOWER_LANES + JET_LANES + OBJECT_LANES;
  localparam int WORDS = `EB_FRAME_WORDS;
  localparam int HEADER_OFFSET = 105;

  // short orbit, committed before the first BCR
  localparam int ORBIT = 32;

  // Channel 17 (slice 1, channel 2) gets a raw code of 1000 on crossings 4 mod
  // 8 from the third orbit on. With the default settings y equals d, the
  // peak is found on that crossing and the ET is 1000.
  localparam int PULSE_CHANNEL = 17;
  localparam int PULSE_RAW = 1000;
  localparam int PULSE_FIRST_ORBIT = 3;

  // The pulse makes jet element 4 (column 0, row 4) 1000 with zero
  // neighbours, so it is one object with ET 1000 just above this threshold.
  localparam int SEED_THRESHOLD = PULSE_RAW - 1;

  // A second commit raises the threshold to the pulse ET from this orbit on,
  // so from its crossing 0 the pulse is no longer above it and gives no object.
  localparam int RAISED_THRESHOLD = PULSE_RAW;
  localparam int RAISED_ORBIT = 5;

  // Every other channel carries a ramp of one code per crossing. It never
  // peaks, so it gives no identification and leaves the frames as they were,
  // while its sample and result words differ by channel and crossing.
  localparam int RAMP_STEP = 8;

  // readout defaults
  localparam int WINDOW = 5;
  localparam int PRE = 2;
  localparam int LATENCY = 40;
  localparam int ZS_THRESHOLD = 'h123;

  localparam int BCR_CYCLE = 300;
  localparam int L1A_CROSSING = 200;
  localparam int QUIET_CROSSING = 260;
  localparam int RUN_CROSSINGS = 330;

  logic clk;
  logic rst_n;
  logic [NUM_SLICES*16-1:0] s_lane_data;
  logic bcr_strobe;
  logic ecr_strobe;
  logic l1a_strobe;
  logic tp_request;
  wire tp_fire;
  wire [TOWER_LANES*16-1:0] m_tower_data;
  wire [JET_LANES*16-1:0] m_jet_data;
  wire [OBJECT_LANES*16-1:0] m_object_data;
  wire m_lane_sof;
  wire [63:0] m_axis_tdata;
  wire m_axis_tvalid;
  logic m_axis_tready;
  wire m_axis_tlast;
  wire busy;
  logic [15:0] s_axil_awaddr;
  logic s_axil_awvalid;
  wire s_axil_awready;
  logic [31:0] s_axil_wdata;
  logic [3:0] s_axil_wstrb;
  logic s_axil_wvalid;
  wire s_axil_wready;
  wire [1:0] s_axil_bresp;
  wire s_axil_bvalid;
  logic s_axil_bready;
  logic [15:0] s_axil_araddr;
  logic s_axil_arvalid;
  wire s_axil_arready;
  wire [31:0] s_axil_rdata;
  wire [1:0] s_axil_rresp;
  wire s_axil_rvalid;
  logic s_axil_rready;
  wire irq;
  wire [9:0] control_outputs = {
    m_lane_sof,
    m_axis_tvalid,
    busy,
    irq,
    tp_fire,
    s_axil_awready,
    s_axil_wready,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rvalid
  };

  `EB_TOP_MODULE #(
      .NUM_SLICES(NUM_SLICES)
  ) u_top (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lane_data   (s_lane_data),
      .bcr_strobe    (bcr_strobe),
      .ecr_strobe    (ecr_strobe),
      .l1a_strobe    (l1a_strobe),
      .tp_request    (tp_request),
      .tp_fire       (tp_fire),
      .m_tower_data  (m_tower_data),
      .m_jet_data    (m_jet_data),
      .m_object_data (m_object_data),
      .m_lane_sof    (m_lane_sof),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tlast  (m_axis_tlast),
      .busy          (busy),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .irq           (irq)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // front end: counts from the BCR with the committed orbit
  logic front_running;
  int front_phase;
  int front_crossing;
  int front_orbit;
  logic [15:0] nominal_word[NUM_SLICES];
  logic [15:0] skew_line[NUM_SLICES][1:PHASES-1];

  function automatic int lane_skew(int lane);
    return (3 * lane + 1) % PHASES;
  endfunction

  // crossings are counted from crossing 0 of the first BCR
  function automatic logic pulse_crossing(int crossing);
    return crossing / ORBIT >= PULSE_FIRST_ORBIT && crossing % 8 == 4;
  endfunction

  function automatic logic [13:0] input_raw(int channel, int crossing);
    if (channel == PULSE_CHANNEL) return pulse_crossing(crossing) ? 14'(PULSE_RAW) : 14'd0;
    return 14'(RAMP_STEP * channel + crossing);
  endfunction

  function automatic int front_count();
    return front_orbit * ORBIT + front_crossing;
  endfunction

  always_comb begin
    for (int lane = 0; lane < NUM_SLICES; lane++) begin
      logic [15:0] word;
      word = '0;
      if (front_running) begin
        word[13:0] = input_raw(lane * PHASES + front_phase, front_orbit * ORBIT + front_crossing);
        word[14]   = (front_phase == 0 && front_crossing == 0);
      end
      word[15] = ^word[14:0];
      nominal_word[lane] = word;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NUM_SLICES; lane++) begin
      skew_line[lane][1] <= nominal_word[lane];
      for (int k = 2; k < PHASES; k++) skew_line[lane][k] <= skew_line[lane][k-1];
    end
    if (!rst_n) begin
      front_running <= 1'b0;
    end else if (bcr_strobe && !front_running) begin
      front_running <= 1'b1;
      front_phase <= 0;
      front_crossing <= 0;
      front_orbit <= 0;
    end else if (front_running) begin
      if (front_phase == PHASES - 1) begin
        front_phase <= 0;
        if (front_crossing == ORBIT - 1) begin
          front_crossing <= 0;
          front_orbit <= front_orbit + 1;
        end else begin
          front_crossing <= front_crossing + 1;
        end
      end else begin
        front_phase <= front_phase + 1;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < NUM_SLICES; lane++) begin
      s_lane_data[lane*16+:16] = (lane_skew(lane) == 0) ? nominal_word[lane] :
          skew_line[lane][lane_skew(lane)];
    end
  end

  // checks
  int errors;
  int cycle;
  int reset_end;
  int bcr_cycle;
  logic synced;
  int model_phase;
  int pulse_start[$];
  int pulse_orbit[$];
  int frames_valid;
  int frames_invalid;
  int frames_checked_content;
  int pulse_frames;
  int object_frames;
  int no_object_frames;
  int headers_after_reset;
  logic [15:0] frame_words[LANES][WORDS];
  int frame_word;
  int frame_cycle;
  logic [63:0] beats[$];
  int events;
  int accepts_sent;
  int pulse_events;
  int quiet_events;
  logic [31:0] lfsr;

  typedef struct {
    int number;
    logic [11:0] crossing;
    int central_index;
    int central;
  } accept_t;
  accept_t accepts[$];
  logic [15:0] halfwords[$];
  logic [63:0] expected_beats[$];

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  function automatic logic [15:0] lane_word(int lane);
    if (lane < TOWER_LANES) return m_tower_data[16*lane+:16];
    if (lane < TOWER_LANES + JET_LANES) return m_jet_data[16*(lane-TOWER_LANES)+:16];
    return m_object_data[16*(lane-TOWER_LANES-JET_LANES)+:16];
  endfunction

  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [15:0] word);
    for (int b = 15; b >= 0; b--) begin
      logic feedback;
      feedback = crc[15] ^ word[b];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // a frame of 15 words on every lane, checked when its CRC word has passed
  task automatic check_frame();
    int start;
    logic valid;
    logic pulse;
    logic object;
    logic [`EB_PAYLOAD_BITS-1:0] payload;

    start = frame_cycle - HEADER_OFFSET;
    valid = synced && start > bcr_cycle;
    if (valid) frames_valid++;
    else frames_invalid++;
    pulse  = 1'b0;
    object = 1'b0;
    foreach (pulse_start[i]) begin
      if (pulse_start[i] == start) begin
        pulse  = 1'b1;
        object = pulse_orbit[i] < RAISED_ORBIT;
      end
    end
    if (pulse) pulse_frames++;

    for (int lane = 0; lane < LANES; lane++) begin
      logic [15:0] crc;
      crc = 16'hFFFF;
      for (int w = 0; w < WORDS - 1; w++) crc = crc_word(crc, frame_words[lane][w]);
      if (crc != frame_words[lane][WORDS-1])
        fail($sformatf("lane %0d CRC %h, expected %h", lane, frame_words[lane][WORDS-1], crc));
      if (frame_words[lane][0][`EB_HEADER_NOT_VALID] != !valid)
        fail($sformatf(
             "frame at %0d: not-valid bit %b",
             frame_cycle,
             frame_words[lane][0][`EB_HEADER_NOT_VALID]
             ));
      if (valid && frame_words[lane][0][`EB_HEADER_CROSSING] !=
          12'(((start - bcr_cycle - 1) / PHASES) % ORBIT))
        fail($sformatf(
             "frame at %0d: crossing %0d", frame_cycle, frame_words[lane][0][`EB_HEADER_CROSSING]));

      payload = '0;
      for (int w = 1; w <= 13; w++)
      payload = (payload << 16) | `EB_PAYLOAD_BITS'(frame_words[lane][w]);
      if (!valid && payload != '0)
        fail($sformatf("lane %0d: payload of a frame that is not valid", lane));

      // Content is checked once every lane has locked and its masks have
      // cleared, from the second orbit after the BCR on.
      if (valid && start > bcr_cycle + 2 * ORBIT * PHASES) begin
        logic [`EB_PAYLOAD_BITS-1:0] expected;
        expected = '0;
        if (lane == 0 && pulse) begin
          expected[`EB_PAYLOAD_BITS-1-PULSE_CHANNEL*10-:10] = 10'(PULSE_RAW);
          expected[5] = 1'b1;
        end
        // every jet lane carries the crossing total
        if (lane == TOWER_LANES && pulse) begin
          expected[`EB_PAYLOAD_BITS-1-(PULSE_CHANNEL/4)*12-:12] = 12'(PULSE_RAW);
        end
        if (lane >= TOWER_LANES && lane < TOWER_LANES + JET_LANES && pulse)
          expected[27:4] = 24'(PULSE_RAW);
        // one object: count 1, then row, saturation bit and cluster ET
        if (lane == TOWER_LANES + JET_LANES && object) begin
          expected[207:204] = 4'd1;
          expected[203:183] = {4'((PULSE_CHANNEL / 4) % 15), 1'b0, 16'(PULSE_RAW)};
        end
        if (lane == TOWER_LANES + JET_LANES && pulse) begin
          if (object) object_frames++;
          else no_object_frames++;
        end
        if (payload != expected)
          fail($sformatf(
               "lane %0d frame of %0d: payload %h, expected %h", lane, start, payload, expected));
        if (lane == 0) frames_checked_content++;
      end
    end
  endtask

  // Default settings: pedestal 0, y[n] = raw[n], peak threshold 0, every
  // range HIGH, calibration e = y, veto 2. The pulses are 8 crossings apart,
  // so every peak is identified.
  function automatic logic [15:0] sample_word(int channel, int crossing);
    logic [13:0] raw;
    logic above;
    raw   = input_raw(channel, crossing);
    above = raw >= ((channel == 0) ? 14'(ZS_THRESHOLD) : 14'd0);
    return {above, 1'b0, raw};
  endfunction

  function automatic logic [15:0] result_word(int channel, int crossing);
    int   y;
    logic peak;
    y = input_raw(channel, crossing);
    peak = y > input_raw(channel, crossing - 1) && y >= input_raw(channel, crossing + 1);
    return {4'b0000, peak, peak, 10'(y > 1023 ? 1023 : y)};
  endfunction

  function automatic logic window_has_pulse(int central);
    for (int w = 0; w < WINDOW; w++) if (pulse_crossing(central - PRE + w)) return 1'b1;
    return 1'b0;
  endfunction

  // header, records of W sample words and the result word, trailer
  task automatic build_event(accept_t accept);
    int length;
    halfwords.delete();
    for (int channel = 0; channel < CHANNELS; channel++) begin
      for (int w = 0; w < WINDOW; w++) begin
        halfwords.push_back(sample_word(channel, accept.central - PRE + w));
      end
      halfwords.push_back(result_word(channel, accept.central));
    end
    while (halfwords.size() % 4 != 0) halfwords.push_back(16'h0000);

    expected_beats.delete();
    expected_beats.push_back({8'hEB, 8'h04, 8'd0, 24'(accept.number), 4'd0, accept.crossing});
    expected_beats.push_back({
                             8'(CHANNELS),
                             3'(WINDOW),
                             3'(PRE),
                             2'b00,
                             8'(LATENCY),
                             8'd0,
                             4'd0,
                             12'(accept.central_index),
                             16'd0
                             });
    for (int i = 0; i < halfwords.size(); i += 4)
      expected_beats.push_back({halfwords[i], halfwords[i+1], halfwords[i+2], halfwords[i+3]});
    length = expected_beats.size() + 1;
    expected_beats.push_back({8'hE0, 8'd0, 24'(accept.number), 8'd0, 16'(length)});
  endtask

  task automatic check_event();
    accept_t accept;
    int mismatches;
    events++;
    if (accepts.size() == 0) begin
      fail("event without an accept");
      return;
    end
    accept = accepts.pop_front();
    build_event(accept);
    if (window_has_pulse(accept.central)) pulse_events++;
    else quiet_events++;
    if (beats.size() != expected_beats.size())
      fail(
          $sformatf(
          "event %0d of %0d beats, expected %0d", accept.number, beats.size(), expected_beats.size()
          ));
    mismatches = 0;
    for (int i = 0; i < beats.size() && i < expected_beats.size(); i++) begin
      if (beats[i] !== expected_beats[i]) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf(
               "event %0d beat %0d: %h, expected %h", accept.number, i, beats[i], expected_beats[i]
               ));
      end
    end
    if (mismatches > 4)
      fail($sformatf("event %0d: %0d beats differ in all", accept.number, mismatches));
  endtask

  // The reset reaches the units two cycles after the port. The transfer
  // ports are closed while rst_n or either stage of the tree is low, and the
  // unit outputs show reset values from the cycle after the units are reset.
  logic reset_stage1 = 1'b1;
  logic reset_stage2 = 1'b1;
  logic reset_stage3 = 1'b1;

  always_ff @(posedge clk) begin
    reset_stage1 <= rst_n;
    reset_stage2 <= reset_stage1;
    reset_stage3 <= reset_stage2;
  end

  task automatic check_cycle();
    if (!rst_n || !reset_stage1 || !reset_stage2) begin
      if ({s_axil_awready, s_axil_wready, s_axil_arready, s_axil_bvalid, s_axil_rvalid,
           m_axis_tvalid} !== '0)
        fail("transfer port open during reset");
    end
    if (!reset_stage3) begin
      if ({m_tower_data, m_jet_data, m_object_data, m_lane_sof} !== '0)
        fail("lanes not zero in reset");
      if ({busy, irq, tp_fire} !== 3'b100) fail("busy low, irq or tp_fire in reset");
      headers_after_reset = 0;
      frame_word = WORDS;
    end
    if (!rst_n || !reset_stage3) return;

    // Every check below compares known values, so an unknown output fails here.
    if ($isunknown(control_outputs)) fail("unknown control output");
    if ($isunknown({m_tower_data, m_jet_data, m_object_data})) fail("unknown lane bits");
    if (m_axis_tvalid && $isunknown({m_axis_tdata, m_axis_tlast})) fail("unknown stream beat");

    // lanes stay zero after reset until the first header
    if (headers_after_reset == 0 && !m_lane_sof &&
        (m_tower_data != '0 || m_jet_data != '0 || m_object_data != '0))
      fail("lanes not zero before the first header");

    // header pacing and frames
    if (m_lane_sof != (model_phase == 0))
      fail($sformatf("m_lane_sof %b in phase %0d", m_lane_sof, model_phase));
    if (m_lane_sof) begin
      if (headers_after_reset == 0 && lane_word(0) != 16'h0008)
        fail($sformatf("first header after reset %h", lane_word(0)));
      headers_after_reset++;
      frame_word  = 0;
      frame_cycle = cycle;
    end
    if (frame_word < WORDS) begin
      for (int lane = 0; lane < LANES; lane++) frame_words[lane][frame_word] = lane_word(lane);
      if (frame_word == WORDS - 1) check_frame();
      frame_word++;
    end

    // pulse crossings, by the nominal cycle of channel 0
    if (front_running && front_phase == 0 && pulse_crossing(front_count())) begin
      pulse_start.push_back(cycle);
      pulse_orbit.push_back(front_orbit);
    end

    // readout stream
    if (m_axis_tvalid && m_axis_tready) begin
      beats.push_back(m_axis_tdata);
      if (m_axis_tlast) begin
        check_event();
        beats.delete();
      end
    end
  endtask

  always @(posedge clk) begin
    if (!reset_stage2) begin
      model_phase <= 0;
      synced <= 1'b0;
    end else if (bcr_strobe && !synced) begin
      model_phase <= 0;
      synced <= 1'b1;
    end else begin
      model_phase <= (model_phase + 1) % PHASES;
    end
  end

  initial begin
    cycle = 0;
    errors = 0;
    frames_valid = 0;
    frames_invalid = 0;
    frames_checked_content = 0;
    pulse_frames = 0;
    object_frames = 0;
    no_object_frames = 0;
    headers_after_reset = 0;
    frame_word = WORDS;
    events = 0;
    accepts_sent = 0;
    pulse_events = 0;
    quiet_events = 0;
    forever begin
      @(posedge clk);
      check_cycle();
      cycle++;
    end
  end

  // backpressure on the stream
  always @(negedge clk) begin
    lfsr <= {lfsr[30:0], lfsr[31] ^ lfsr[21] ^ lfsr[1] ^ lfsr[0]};
    m_axis_tready <= (lfsr[2:0] != 3'd0);
  end

  // AXI4-Lite master
  task automatic axil_write(input logic [15:0] address, input logic [31:0] data);
    logic address_done;
    logic data_done;
    int   wait_cycles;
    @(negedge clk);
    s_axil_awaddr = address;
    s_axil_awvalid = 1'b1;
    s_axil_wdata = data;
    s_axil_wstrb = 4'hF;
    s_axil_wvalid = 1'b1;
    s_axil_bready = 1'b1;
    address_done = 1'b0;
    data_done = 1'b0;
    wait_cycles = 0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (s_axil_awvalid && s_axil_awready) address_done = 1'b1;
      if (s_axil_wvalid && s_axil_wready) data_done = 1'b1;
      @(negedge clk);
      if (address_done) s_axil_awvalid = 1'b0;
      if (data_done) s_axil_wvalid = 1'b0;
      if (++wait_cycles > 1000) $fatal(1, "AXI4-Lite write to %h never accepted", address);
    end
    do @(posedge clk); while (s_axil_bvalid !== 1'b1);
    if (s_axil_bresp !== `EB_RESP_OKAY)
      fail($sformatf("write to %h answered %b", address, s_axil_bresp));
    @(negedge clk);
    s_axil_bready = 1'b0;
  endtask

  task automatic axil_read(input logic [15:0] address, output logic [31:0] data);
    int wait_cycles;
    @(negedge clk);
    s_axil_araddr = address;
    s_axil_arvalid = 1'b1;
    s_axil_rready = 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > 1000) $fatal(1, "AXI4-Lite read of %h never accepted", address);
    end while (s_axil_arready !== 1'b1);
    @(negedge clk);
    s_axil_arvalid = 1'b0;
    while (s_axil_rvalid !== 1'b1) @(posedge clk);
    data = s_axil_rdata;
    if ($isunknown(data)) fail($sformatf("read of %h gave unknown bits %h", address, data));
    if (s_axil_rresp !== `EB_RESP_OKAY)
      fail($sformatf("read of %h answered %b", address, s_axil_rresp));
    @(negedge clk);
    s_axil_rready = 1'b0;
  endtask

  function automatic logic [15:0] channel_address(int slice, int channel, logic [3:0] word);
    return 16'(32'h4000 + 32'h400 * slice + 32'h40 * channel + 4 * int'(word));
  endfunction

  task automatic wait_until(int when);
    while (cycle < when) @(negedge clk);
  endtask

  // free-running index of the crossing of a cycle after the first BCR
  function automatic int crossing_index(int when);
    return (bcr_cycle - reset_end) / PHASES + 1 + (when - bcr_cycle - 1) / PHASES;
  endfunction

  function automatic int central_crossing(int when);
    return crossing_index(when) - LATENCY - crossing_index(bcr_cycle + 1);
  endfunction

  task automatic wait_for_central(int residue);
    while (central_crossing(cycle) % 8 != residue) @(negedge clk);
  endtask

  // The lanes lock at crossing ORBIT, and the expected result word needs the
  // samples from three crossings before the central one unmasked.
  task automatic accept();
    accept_t entry;
    entry.number = accepts_sent++;
    entry.crossing = 12'(((cycle - bcr_cycle - 1) / PHASES) % ORBIT);
    entry.central_index = crossing_index(cycle) - LATENCY;
    entry.central = central_crossing(cycle);
    if (entry.central - 3 < ORBIT) fail("accept window reaches crossings before the lock");
    accepts.push_back(entry);
    l1a_strobe = 1'b1;
    @(negedge clk);
    l1a_strobe = 1'b0;
  endtask

  initial begin
    logic [31:0] data;

    rst_n = 1'b0;
    bcr_strobe = 1'b0;
    ecr_strobe = 1'b0;
    l1a_strobe = 1'b0;
    tp_request = 1'b0;
    s_axil_awaddr = '0;
    s_axil_awvalid = 1'b0;
    s_axil_wdata = '0;
    s_axil_wstrb = '0;
    s_axil_wvalid = 1'b0;
    s_axil_bready = 1'b0;
    s_axil_araddr = '0;
    s_axil_arvalid = 1'b0;
    s_axil_rready = 1'b0;
    lfsr = 32'h1234_5678;
    bcr_cycle = -1;
    repeat (8) @(negedge clk);
    rst_n = 1'b1;
    reset_end = cycle + 2;

    // registers
    axil_read(16'h0000, data);
    if (data != {16'hEB50, 8'(NUM_SLICES), 4'd1, 4'd5}) fail($sformatf("ID %h", data));
    axil_read(channel_address(NUM_SLICES - 1, 14, `EB_WORD_COEF23), data);
    if (data != 32'h0000_0001) fail($sformatf("COEF23 of the last channel %h", data));
    axil_write(channel_address(0, 0, `EB_WORD_ZS_THR), ZS_THRESHOLD);
    axil_read(channel_address(0, 0, `EB_WORD_ZS_THR), data);
    if (data != 32'(ZS_THRESHOLD)) fail($sformatf("ZS_THR read back %h", data));
    axil_write(16'h0040, ORBIT - 1);
    axil_read(16'h0090, data);
    if (data != 32'd0) fail($sformatf("SEED_THRESHOLD after reset %h", data));
    axil_write(16'h0090, SEED_THRESHOLD);
    axil_read(16'h0090, data);
    if (data != 32'(SEED_THRESHOLD)) fail($sformatf("SEED_THRESHOLD read back %h", data));
    axil_write(16'h0004, 32'h1);

    // first BCR, in phase 6 so that it cuts a frame short
    wait_until(BCR_CYCLE);
    while (model_phase != 6) @(negedge clk);
    bcr_strobe = 1'b1;
    bcr_cycle  = cycle;
    @(negedge clk);
    bcr_strobe = 1'b0;

    // lock after one orbit of markers
    wait_until(bcr_cycle + 3 * ORBIT * PHASES);
    axil_read(16'h0008, data);
    if (data[0] != 1'b1 || data[2] != 1'b1) fail($sformatf("STATUS %h after three orbits", data));
    axil_read(16'h0004, data);
    if (data[0] != 1'b0) fail("commit still pending");

    // raised threshold, committed at the start of RAISED_ORBIT
    while (!(front_orbit == RAISED_ORBIT - 1 && front_crossing == 12)) @(negedge clk);
    axil_write(16'h0090, RAISED_THRESHOLD);
    axil_read(16'h0090, data);
    if (data != 32'(RAISED_THRESHOLD)) fail($sformatf("SEED_THRESHOLD read back %h", data));
    axil_write(16'h0004, 32'h1);
    if (front_orbit != RAISED_ORBIT - 1) fail("threshold commit requested too late");

    // accept with the pulse in its central crossing, once the pipeline memory is full
    wait_until(reset_end + L1A_CROSSING * PHASES + 7);
    if (busy !== 1'b0) fail("busy after 128 crossings");
    wait_for_central(4);
    accept();

    // one crossing later, queued behind the first event
    repeat (PHASES - 1) @(negedge clk);
    if (events != 0) fail("first event done before the second accept");
    accept();

    // window without a pulse
    wait_until(reset_end + QUIET_CROSSING * PHASES + 7);
    wait_for_central(0);
    accept();

    wait_until(reset_end + RUN_CROSSINGS * PHASES);

    $display(
        "eb_top_smoke_tb NUM_SLICES=%0d: %0d cycles, %0d valid frames (%0d with content checked, %0d pulses), %0d not valid, %0d events",
        NUM_SLICES, cycle, frames_valid, frames_checked_content, pulse_frames, frames_invalid,
        events);
    $display(
        "eb_top_smoke_tb: %0d pulses checked with an object, %0d without one at the raised threshold",
        object_frames, no_object_frames);
    if (frames_checked_content < 100 || pulse_frames < 10) fail("too few frames checked");
    if (object_frames < 4 || no_object_frames < 8)
      fail($sformatf(
           "%0d pulse objects and %0d pulses without one checked", object_frames, no_object_frames
           ));
    $display("eb_top_smoke_tb: %0d events checked beat by beat, %0d with a pulse in the window",
             events, pulse_events);
    if (events != accepts_sent || accepts_sent != 3)
      fail($sformatf("%0d events for %0d accepts", events, accepts_sent));
    if (pulse_events != 2 || quiet_events != 1)
      fail($sformatf("%0d windows with a pulse and %0d without", pulse_events, quiet_events));
    if (errors != 0) $fatal(1, "FAIL eb_top_smoke_tb: %0d errors", errors);
    $display("PASS eb_top_smoke_tb");
    $finish;
  end

endmodule
