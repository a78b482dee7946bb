// Unit test of eb_sum and eb_frame against frames built from the specification
`include "eb_defs.vh"

// hashes and tags are only partly used
/* verilator lint_off UNUSEDSIGNAL */

module eb_frame_tb #(
    parameter int NUM_SLICES = 16
);

  localparam int PHASES = `EB_PHASES;
  localparam int CHANNELS = NUM_SLICES * PHASES;
  localparam int TOWER_LANES = 3 * NUM_SLICES / 4;
  localparam int JET_LANES = NUM_SLICES / 4;
  localparam int OBJECT_LANES = NUM_SLICES / 4;
  localparam int LANES = TOWER_LANES + JET_LANES + OBJECT_LANES;
  localparam int COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam int NUM_JETS = CHANNELS / 4;
  localparam int TAG_W = `EB_TAG_W;
  localparam int HEADER_OFFSET = 105;
  localparam int RESULT_OFFSET = 79;
  localparam int OBJECT_OFFSET = 101;
  localparam int WORDS = `EB_FRAME_WORDS;
  localparam int INDEX_MOD = 4096;
  // The header due in the first cycle after reset is not sent, so one frame
  // fewer than the chain holds leaves with a zero tag.
  localparam int ZERO_TAG_FRAMES = HEADER_OFFSET / PHASES - 1;

  // An odd orbit makes the crossing number keep its parity across the wrap,
  // so banks picked by crossing parity would collide here.
  localparam int ORBIT = 37;

  logic clk;
  logic rst_n;
  logic bcr;
  int   epoch;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
    bcr   = 1'b0;
    epoch = 0;
  end

  always #1 clk = ~clk;

  // timing counters
  int phase;
  int crossing;
  int index;
  logic sync;
  longint cycle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase <= 0;
      crossing <= 0;
      index <= 0;
      sync <= 1'b0;
    end else if (bcr && !sync) begin
      phase <= 0;
      crossing <= 0;
      index <= (index + 1) % INDEX_MOD;
      sync <= 1'b1;
    end else if (phase == PHASES - 1) begin
      phase <= 0;
      index <= (index + 1) % INDEX_MOD;
      crossing <= (bcr || crossing == ORBIT - 1) ? 0 : crossing + 1;
    end else begin
      phase <= phase + 1;
    end
  end

  // phase of the next cycle, which paces the output registers
  logic [`EB_PHASE_W-1:0] phase_next;

  always_comb begin
    if (!rst_n || (bcr && !sync) || phase == PHASES - 1) phase_next = '0;
    else phase_next = `EB_PHASE_W'(phase + 1);
  end

  // hash for stimulus that can be rebuilt when a frame is checked
  function automatic logic [31:0] mix(int a, int b, int c);
    logic [31:0] h;
    h = 32'(a) * 32'd73856093 ^ 32'(b) * 32'd19349663 ^ 32'(c) * 32'd83492791 ^ 32'h2545F491;
    h = h ^ (h >> 16);
    h = h * 32'h7feb352d;
    h = h ^ (h >> 15);
    h = h * 32'h846ca68b;
    h = h ^ (h >> 16);
    return h;
  endfunction

  // header flags of a crossing
  function automatic logic [2:0] crossing_flags(int ep, int idx);
    logic [31:0] h;
    h = mix(ep, idx, -1);
    return {h[3:2] == 2'b00, h[5:4] == 2'b00, h[7:6] != 2'b00};
  endfunction

  // Crossings with index 0 to 7 mod 16 give every channel a distinct ET that
  // also differs between neighbouring crossings. The others are random, and
  // one in sixteen carries saturated towers.
  function automatic logic [9:0] tower_of(int ep, int idx, int g);
    logic [31:0] h;
    h = mix(ep, idx, g);
    if (idx % 16 < 8) return 10'(4 * g + idx % 4 + 1);
    if (idx % 16 == 15 && h[7:0] == 8'd0) return 10'd1023;
    if (h[11:8] < 4'd3) return 10'd0;
    return 10'(h[31:16] % 16'd1023);
  endfunction

  // input mode, switching between runs of four crossings
  function automatic logic mode_of(int ep, int idx);
    logic [31:0] h;
    h = mix(ep, idx / 4, -2);
    return h[9];
  endfunction

  function automatic logic [15:0] result_of(int ep, int idx, int g);
    logic [31:0] h;
    logic [15:0] word;
    h = mix(ep, idx, g + 100000);
    word = h[31:16];
    word[`EB_RESULT_SPARE] = 1'b0;
    word[`EB_RESULT_MASK] = (h[6:0] == 7'd0);
    word[`EB_RESULT_ID] = (h[11:7] == 5'd0);
    word[`EB_RESULT_SATPULSE] = h[12];
    return word;
  endfunction

  // Objects of column j, as eb_cluster would hand them over: a count of 0 to 8,
  // distinct rows in ascending order, slots from the count on zero. Crossings
  // with index 9 mod 16 carry the two objects of the specification's example
  // in column 0.
  typedef struct {
    int   count;
    int   row[8];
    logic sat[8];
    int   et[8];
  } objects_t;

  function automatic objects_t objects_of(int ep, int idx, int j);
    objects_t objects;
    logic [31:0] h;
    logic [31:0] rows;
    h = mix(ep, idx, j + 200000);
    objects.count = 0;
    for (int i = 0; i < 8; i++) begin
      objects.row[i] = 0;
      objects.sat[i] = 1'b0;
      objects.et[i]  = 0;
    end
    if (idx % 16 == 9 && j == 0) begin
      objects.count  = 2;
      objects.row[0] = 3;
      objects.et[0]  = 240;
      objects.row[1] = 5;
      objects.et[1]  = 240;
      return objects;
    end
    // every eighth crossing fills all eight slots
    rows = (h[2:0] == 3'd0) ? 32'h5555 : mix(ep, idx, j + 300000);
    for (int r = 0; r < 15 && objects.count < int'(h[7:4] % 4'd9); r++) begin
      if (rows[r]) begin
        logic [31:0] e;
        e = mix(ep, idx, 1000 * j + r + 400000);
        objects.row[objects.count] = r;
        objects.sat[objects.count] = (e[4:0] == 5'd0);
        objects.et[objects.count] = objects.sat[objects.count] ? 65535 : int'(e[31:16]) % 36847;
        objects.count++;
      end
    end
    return objects;
  endfunction

  function automatic logic [COLUMN_W-1:0] column_word(objects_t objects);
    logic [COLUMN_W-1:0] column;
    column = '0;
    column[`EB_OBJECT_COUNT] = 4'(objects.count);
    for (int i = 0; i < objects.count; i++)
    column[COLUMN_W-5-21*i-:21] = {4'(objects.row[i]), objects.sat[i], 16'(objects.et[i])};
    return column;
  endfunction

  // tag of the current cycle and the delay chain
  logic [TAG_W-1:0] tag_0;
  logic [TAG_W-1:0] tag_pipe[1:HEADER_OFFSET];

  always_comb begin
    logic [2:0] flags;
    flags = crossing_flags(epoch, index);
    tag_0 = '0;
    tag_0[`EB_TAG_PHASE] = 4'(phase);
    tag_0[`EB_TAG_CROSSING] = 12'(crossing);
    tag_0[`EB_TAG_INDEX] = 12'(index);
    tag_0[`EB_TAG_EMPTY] = flags[0];
    tag_0[`EB_TAG_ORBIT_START] = (crossing == 0);
    tag_0[`EB_TAG_COMMIT] = flags[1];
    tag_0[`EB_TAG_TEST_PULSE] = flags[2];
    tag_0[`EB_TAG_SYNC] = sync;
    tag_0[`EB_TAG_VALID] = 1'b1;
    tag_0[`EB_TAG_OVERSAMPLED] = mode_of(epoch, index);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int k = 1; k <= HEADER_OFFSET; k++) tag_pipe[k] <= '0;
    end else begin
      tag_pipe[1] <= tag_0;
      for (int k = 2; k <= HEADER_OFFSET; k++) tag_pipe[k] <= tag_pipe[k-1];
    end
  end

  wire [TAG_W-1:0] tag_79 = tag_pipe[RESULT_OFFSET];
  wire [TAG_W-1:0] tag_101 = tag_pipe[OBJECT_OFFSET];
  wire [TAG_W-1:0] tag_104 = tag_pipe[HEADER_OFFSET-1];
  wire [TAG_W-1:0] tag_105 = tag_pipe[HEADER_OFFSET];

  // slice outputs at offset 79
  logic [NUM_SLICES*`EB_ET_W-1:0] tower_et;
  logic [NUM_SLICES*16-1:0] result_word;

  always_comb begin
    int idx;
    int channel_phase;
    idx = int'(tag_79[`EB_TAG_INDEX]);
    channel_phase = int'(tag_79[`EB_TAG_PHASE]);
    for (int s = 0; s < NUM_SLICES; s++) begin
      tower_et[s*`EB_ET_W+:`EB_ET_W] = tower_of(epoch, idx, PHASES * s + channel_phase);
      result_word[s*16+:16] = result_of(epoch, idx, PHASES * s + channel_phase);
    end
  end

  // object columns of a crossing, from T0(n)+101 to T0(n)+115
  logic [OBJECT_LANES*COLUMN_W-1:0] object_column;

  always_comb begin
    for (int j = 0; j < OBJECT_LANES; j++)
    object_column[j*COLUMN_W+:COLUMN_W] =
        column_word(objects_of(epoch, int'(tag_101[`EB_TAG_INDEX]), j));
  end

  // design under test
  wire [NUM_SLICES*PHASES/4*`EB_JET_W-1:0] jet_element;
  wire [`EB_TOTAL_W-1:0] crossing_total;
  wire [TOWER_LANES*16-1:0] m_tower_data;
  wire [JET_LANES*16-1:0] m_jet_data;
  wire [OBJECT_LANES*16-1:0] m_object_data;
  wire m_lane_sof;

  eb_sum #(
      .NUM_SLICES(NUM_SLICES)
  ) u_sum (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_79        (tag_79),
      .tower_et      (tower_et),
      .jet_element   (jet_element),
      .crossing_total(crossing_total)
  );

  eb_frame #(
      .NUM_SLICES(NUM_SLICES)
  ) u_frame (
      .clk           (clk),
      .rst_n         (rst_n),
      .phase_next    (phase_next),
      .tag_79        (tag_79),
      .tag_104       (tag_104),
      .tag_105       (tag_105),
      .tower_et      (tower_et),
      .result_word   (result_word),
      .jet_element   (jet_element),
      .crossing_total(crossing_total),
      .object_column (object_column),
      .m_tower_data  (m_tower_data),
      .m_jet_data    (m_jet_data),
      .m_object_data (m_object_data),
      .m_lane_sof    (m_lane_sof)
  );

  // reference CRC, one bit at a time
  function automatic logic [15:0] crc_word(logic [15:0] crc, logic [15:0] word);
    for (int b = 15; b >= 0; b--) begin
      logic feedback;
      feedback = crc[15] ^ word[b];
      crc = {crc[14:0], 1'b0};
      if (feedback) crc = crc ^ 16'h1021;
    end
    return crc;
  endfunction

  // expected frame of the crossing in a tag
  logic [15:0] expected[LANES][WORDS];
  int expected_valid;
  int expected_index;
  int count_jet_full;
  int count_total_full;
  int count_tower_flags[3];
  int count_jet_mid;
  int count_oversampled;
  int count_example;
  int count_object_mid;
  int count_object_sat;
  int count_object_full;
  int count_object_example;

  task automatic build_frame(input logic [TAG_W-1:0] tag);
    logic valid;
    int idx;
    int ets[CHANNELS];
    logic [15:0] results[CHANNELS];
    int jets[NUM_JETS];
    int total;
    logic total_full;
    logic [15:0] header;
    logic [`EB_PAYLOAD_BITS-1:0] payload;
    logic oversampled;

    valid = tag[`EB_TAG_VALID] && tag[`EB_TAG_SYNC];
    idx = int'(tag[`EB_TAG_INDEX]);
    expected_valid = int'(valid);
    expected_index = idx;
    oversampled = mode_of(epoch, idx);
    if (valid && oversampled) count_oversampled++;
    header = {
      tag[`EB_TAG_CROSSING],
      !valid,
      tag[`EB_TAG_TEST_PULSE],
      tag[`EB_TAG_EMPTY],
      tag[`EB_TAG_COMMIT]
    };

    for (int g = 0; g < CHANNELS; g++) begin
      ets[g] = int'(tower_of(epoch, idx, g));
      results[g] = result_of(epoch, idx, g);
    end

    // jet elements and total
    total = 0;
    total_full = 1'b0;
    for (int k = 0; k < NUM_JETS; k++) begin
      logic full;
      jets[k] = 0;
      full = 1'b0;
      for (int m = 0; m < 4; m++) begin
        int g;
        g = 4 * k + m;
        // partner channels (odd slices) are left out of oversampled sums
        if (oversampled && (g / PHASES) % 2 == 1) continue;
        jets[k] += ets[g];
        if (ets[g] == 1023) full = 1'b1;
      end
      if (full) jets[k] = 4095;
      total += jets[k];
      if (jets[k] == 4095) total_full = 1'b1;
    end
    if (total_full) total = 32'hFFFFFF;

    // the jet-element example of the specification, in crossings whose ETs
    // stay below saturation
    if (valid && oversampled && idx % 16 < 8) begin
      count_example++;
      for (int j = 0; j < NUM_SLICES / 4; j++) begin
        int want[15];
        for (int e = 0; e < 15; e++) begin
          want[e] = 0;
          for (int m = 0; m < 4; m++) want[e] += ets[60*j+4*e+m];
        end
        foreach (want[e]) if (e inside {4, 5, 6, 12, 13, 14}) want[e] = 0;
        want[3]  = ets[60*j+12] + ets[60*j+13] + ets[60*j+14];
        want[7]  = ets[60*j+30] + ets[60*j+31];
        want[11] = ets[60*j+44];
        for (int e = 0; e < 15; e++)
        if (jets[15*j+e] != want[e])
          fail($sformatf(
               "reference sum %0d of element %0d is not the example's %0d",
               jets[15*j+e],
               15 * j + e,
               want[e]
               ));
      end
    end

    for (int lane = 0; lane < LANES; lane++) begin
      payload = '0;
      if (valid && lane < TOWER_LANES) begin
        logic any_mid, any_id_sat, any_id;
        any_mid = 1'b0;
        any_id_sat = 1'b0;
        any_id = 1'b0;
        for (int i = 0; i < 20; i++) begin
          int g;
          g = 20 * lane + i;
          payload = (payload << 10) | `EB_PAYLOAD_BITS'(ets[g]);
          any_mid |= results[g][14];
          any_id_sat |= results[g][10] && results[g][13];
          any_id |= results[g][10];
        end
        payload = (payload << 8) |
            `EB_PAYLOAD_BITS'({any_mid, any_id_sat, any_id, oversampled, 4'b0000});
        if (any_mid) count_tower_flags[0]++;
        if (any_id_sat) count_tower_flags[1]++;
        if (any_id) count_tower_flags[2]++;
      end else if (valid && lane >= TOWER_LANES + JET_LANES) begin
        int j;
        objects_t objects;
        logic any_mid, any_sat;
        j = lane - TOWER_LANES - JET_LANES;
        objects = objects_of(epoch, idx, j);
        any_mid = 1'b0;
        any_sat = 1'b0;
        for (int g = 60 * j; g < 60 * j + 60; g++) any_mid |= results[g][14];
        payload[207:204] = 4'(objects.count);
        for (int i = 0; i < objects.count; i++) begin
          payload[203-21*i-:4] = 4'(objects.row[i]);
          payload[199-21*i] = objects.sat[i];
          payload[198-21*i-:16] = 16'(objects.et[i]);
          any_sat |= objects.sat[i];
        end
        payload[3:0] = {any_mid, any_sat, oversampled, 1'b0};
        if (any_mid) count_object_mid++;
        if (any_sat) count_object_sat++;
        if (objects.count == 8) count_object_full++;
        if (idx % 16 == 9 && j == 0) count_object_example++;
      end else if (valid) begin
        int j;
        logic any_mid, any_full;
        j = lane - TOWER_LANES;
        any_mid = 1'b0;
        any_full = 1'b0;
        for (int i = 0; i < 15; i++) begin
          payload = (payload << 12) | `EB_PAYLOAD_BITS'(jets[15*j+i]);
          if (jets[15*j+i] == 4095) any_full = 1'b1;
        end
        for (int g = 60 * j; g < 60 * j + 60; g++) any_mid |= results[g][14];
        payload = (payload << 24) | `EB_PAYLOAD_BITS'(total);
        payload = (payload << 4) | `EB_PAYLOAD_BITS'({any_mid, any_full, total == 32'hFFFFFF, 1'b0});
        if (any_full) count_jet_full++;
        if (total == 32'hFFFFFF) count_total_full++;
        if (any_mid) count_jet_mid++;
      end

      expected[lane][0] = header;
      for (int w = 1; w <= 13; w++) expected[lane][w] = payload[`EB_PAYLOAD_BITS-16*(w-1)-1-:16];
      expected[lane][14] = 16'hFFFF;
      for (int w = 0; w <= 13; w++)
      expected[lane][14] = crc_word(expected[lane][14], expected[lane][w]);
    end
  endtask

  // checks, every cycle
  int errors;
  int frames_valid;
  int frames_invalid;
  int frames_since_reset;
  int frames_zero_tag;
  int frames_cut;
  int words_checked;
  int last_phase;
  longint crossing_start[INDEX_MOD];

  function automatic logic [15:0] lane_word(int lane);
    if (lane < TOWER_LANES) return m_tower_data[16*lane+:16];
    if (lane < TOWER_LANES + JET_LANES) return m_jet_data[16*(lane-TOWER_LANES)+:16];
    return m_object_data[16*(lane-TOWER_LANES-JET_LANES)+:16];
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) $error("cycle %0d: %s", cycle, what);
  endtask

  // The lanes follow the unit in the cycles of the reset itself and are zero
  // from the cycle after it until the first header, which leaves in the next
  // phase 0 that the lanes could load ahead.
  logic reset_before;
  logic quiet;
  logic armed;

  task automatic check_cycle();
    // nothing is known before the first reset has reached the unit
    if (reset_before) armed = 1'b1;
    if (!armed) begin
      reset_before = !rst_n;
      return;
    end

    if (reset_before) begin
      quiet = 1'b1;
      frames_since_reset = 0;
    end else if (phase == 0) begin
      quiet = 1'b0;
    end

    if (quiet) begin
      if (m_tower_data != '0 || m_jet_data != '0 || m_object_data != '0 || m_lane_sof)
        fail($sformatf("lanes not zero after reset, phase %0d", phase));
    end else begin
      if (phase == 0) begin
        if (last_phase != PHASES - 1 && frames_since_reset != 0) frames_cut++;
        build_frame(tag_105);
        frames_since_reset++;
        if (expected_valid != 0) begin
          frames_valid++;
          if (cycle - crossing_start[expected_index] != longint'(HEADER_OFFSET))
            fail($sformatf(
                 "header of index %0d left %0d cycles after its crossing",
                 expected_index,
                 cycle - crossing_start[expected_index]
                 ));
        end else begin
          frames_invalid++;
        end
        // frames of crossings before reset
        if (rst_n && frames_since_reset <= ZERO_TAG_FRAMES) begin
          frames_zero_tag++;
          if (lane_word(0) != 16'h0008)
            fail($sformatf("header %h after reset, expected 0008", lane_word(0)));
        end
      end
      if (m_lane_sof != (phase == 0))
        fail($sformatf("m_lane_sof %b in phase %0d", m_lane_sof, phase));
      for (int lane = 0; lane < LANES; lane++) begin
        if (lane_word(lane) != expected[lane][phase]) begin
          fail($sformatf(
               "lane %0d word %0d: got %h expected %h (index %0d, valid %0d)",
               lane,
               phase,
               lane_word(
                   lane
               ),
               expected[lane][phase],
               expected_index,
               expected_valid
               ));
        end
      end
      // the words of the specification's object-lane example, from its own text
      if (expected_valid != 0 && expected_index % 16 == 9 && phase >= 1 && phase <= 13) begin
        logic [15:0] word;
        logic [15:0] want;
        word = lane_word(TOWER_LANES + JET_LANES);
        case (phase)
          1: want = 16'h2300;
          2: want = 16'h7828;
          3: want = 16'h03C0;
          default: want = 16'h0000;
        endcase
        if (phase == 13) word = word & 16'hFFF0;
        if (word != want)
          fail($sformatf(
               "object lane 0 word %0d of the example: got %h expected %h", phase, word, want));
      end
      words_checked++;
    end

    if (rst_n && phase == 0) crossing_start[index] = cycle;
    last_phase   = phase;
    reset_before = !rst_n;
  endtask

  // Checks run before the edge updates anything, so they see the cycle that
  // the edge closes.
  initial begin
    cycle = 0;
    errors = 0;
    frames_valid = 0;
    frames_invalid = 0;
    frames_since_reset = 0;
    frames_zero_tag = 0;
    frames_cut = 0;
    words_checked = 0;
    last_phase = 0;
    reset_before = 1'b0;
    quiet = 1'b0;
    armed = 1'b0;
    count_jet_full = 0;
    count_total_full = 0;
    count_tower_flags = '{0, 0, 0};
    count_jet_mid = 0;
    count_oversampled = 0;
    count_example = 0;
    count_object_mid = 0;
    count_object_sat = 0;
    count_object_full = 0;
    count_object_example = 0;
    forever begin
      @(posedge clk);
      check_cycle();
      cycle++;
    end
  end

  // stimulus
  task automatic cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_phase(int p);
    do @(negedge clk); while (phase != p);
  endtask

  task automatic pulse_bcr();
    bcr = 1'b1;
    @(negedge clk);
    bcr = 1'b0;
  endtask

  task automatic reset_for(int count);
    rst_n = 1'b0;
    epoch++;
    cycles(count);
    rst_n = 1'b1;
  endtask

  initial begin
    logic [15:0] check;

    // the reference CRC against binascii.crc_hqx(bytes.fromhex('123456789abcdef0'), 0xFFFF)
    check = 16'hFFFF;
    check = crc_word(check, 16'h1234);
    check = crc_word(check, 16'h5678);
    check = crc_word(check, 16'h9abc);
    check = crc_word(check, 16'hdef0);
    if (check != 16'h0524) $fatal(1, "reference CRC %h, expected 0524", check);

    // reset, free running, then a first BCR that cuts a crossing short
    @(negedge clk);
    reset_for(4);
    cycles(60 * PHASES);
    wait_phase(7);
    pulse_bcr();
    cycles(150 * PHASES);

    // later BCRs: one in the wrong phase, one that realigns the crossing
    wait_phase(5);
    pulse_bcr();
    cycles(10 * PHASES + 3);
    wait_phase(14);
    pulse_bcr();
    cycles(30 * PHASES);

    // reset in traffic, then a first BCR in phase 14
    wait_phase(9);
    reset_for(3);
    cycles(20 * PHASES);
    wait_phase(14);
    pulse_bcr();
    cycles(120 * PHASES);

    // one-cycle reset, first BCR in phase 3
    wait_phase(2);
    reset_for(1);
    cycles(9 * PHASES);
    wait_phase(3);
    pulse_bcr();
    cycles(60 * PHASES);

    // a short reset in every phase, each followed by a first BCR
    for (int p = 0; p < PHASES; p++) begin
      wait_phase(p);
      reset_for(1 + p % 3);
      cycles(2 * PHASES);
      wait_phase((4 * p) % PHASES);
      pulse_bcr();
      cycles(10 * PHASES);
    end

    $display(
        "eb_frame_tb NUM_SLICES=%0d: %0d words, %0d valid frames, %0d not valid (%0d before reset), %0d cut short",
        NUM_SLICES, words_checked, frames_valid, frames_invalid, frames_zero_tag, frames_cut);
    $display("  tower flags mid %0d id&sat %0d id %0d, jet lanes mid %0d full %0d, total full %0d",
             count_tower_flags[0], count_tower_flags[1], count_tower_flags[2], count_jet_mid,
             count_jet_full, count_total_full);
    $display("  %0d oversampled frames, %0d of them checked against the jet-element example",
             count_oversampled, count_example);

    if (frames_valid < 300) fail("too few valid frames");
    if (frames_zero_tag != (3 + PHASES) * ZERO_TAG_FRAMES)
      fail("wrong count of frames before reset");
    if (frames_cut < PHASES) fail("too few frames cut short by a first BCR");
    if (count_jet_full == 0 || count_total_full == 0) fail("no saturated jet element or total");
    if (count_tower_flags[0] == 0 || count_tower_flags[1] == 0 || count_jet_mid == 0)
      fail("lane flags not exercised");
    $display("  object lanes: mid %0d, saturated %0d, eight objects %0d, example %0d",
             count_object_mid, count_object_sat, count_object_full, count_object_example);
    if (count_oversampled < 100 || count_example < 20) fail("too few oversampled crossings");
    if (count_object_mid == 0 || count_object_sat == 0 || count_object_full == 0 ||
        count_object_example < 10)
      fail("object-lane flags, full columns or the example not exercised");
    if (errors != 0) $fatal(1, "FAIL eb_frame_tb: %0d errors", errors);
    $display("PASS eb_frame_tb");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
