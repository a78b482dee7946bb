// Directed self-checking test of eb_playback and eb_spy on one slice
`timescale 1ns / 1ps
`include "eb_defs.vh"

// The model computes in int, samples whole register words and updates its
// state with blocking assignments in clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module eb_spy_tb;

  localparam int SLICE = 1;
  localparam int ORBIT = 40;
  localparam int CHANNELS = 15;
  localparam int CROSSINGS = 32;
  localparam int DEPTH = 80;
  localparam int HISTORY = 84;
  localparam int LANE_SLOT = 15;
  localparam int WORD_SPY_ADDR = 4;
  localparam int WORD_SPY_DATA = 5;
  localparam int WORD_PLAYBACK_ADDR = 6;
  localparam int WORD_PLAYBACK_DATA = 7;
  localparam int WRITE_SPACING = 4;
  localparam int POST_DEFAULT = 16;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT inputs
  // two-state, so that reset is low from time 0
  bit                             run_request;
  bit                             rst_n;
  logic [          `EB_TAG_W-1:0] tag_body = '0;
  logic                           cfg_write = 1'b0;
  logic                           cfg_read = 1'b0;
  logic [                   11:0] cfg_addr = 12'd0;
  logic [                   31:0] cfg_wdata = 32'd0;
  logic [                    3:0] cfg_wstrb = 4'd0;
  logic                           playback_enable = 1'b0;
  logic [                    4:0] playback_length = 5'd0;
  logic                           spy_source = 1'b0;
  logic                           spy_on_accept = 1'b0;
  logic                           spy_on_test_pulse = 1'b0;
  logic [                    7:0] spy_post = 8'(POST_DEFAULT);
  logic                           spy_trigger = 1'b0;
  logic                           spy_arm = 1'b0;
  logic                           acc_valid = 1'b0;
  logic                           tp_fire = 1'b0;

  wire  [          `EB_TAG_W-1:0] tag_0;
  wire  [(DEPTH+1)*`EB_TAG_W-1:0] taps;
  wire  [          `EB_TAG_W-1:0] tag_20 = taps[20*`EB_TAG_W+:`EB_TAG_W];
  wire  [          `EB_TAG_W-1:0] tag_22 = taps[22*`EB_TAG_W+:`EB_TAG_W];
  wire  [          `EB_TAG_W-1:0] tag_24 = taps[24*`EB_TAG_W+:`EB_TAG_W];
  wire  [          `EB_TAG_W-1:0] tag_79 = taps[79*`EB_TAG_W+:`EB_TAG_W];
  wire  [                   31:0] playback_rdata;
  wire  [                   31:0] spy_rdata;
  wire  [                   31:0] cfg_rdata = playback_rdata | spy_rdata;
  wire  [                   13:0] pb_raw;
  wire                            pb_mask;
  wire                            pb_played;

  assign tag_0 = {tag_body[`EB_TAG_W-1:`EB_TAG_VALID+1], rst_n, tag_body[`EB_TAG_VALID-1:0]};

  // aligned, sample and result words are functions of the tag at their offset
  function automatic logic [15:0] aligned_word(int index, int phase);
    logic [13:0] raw;
    raw = 14'((index * 211 + phase * 37 + 5) & 14'h3FFF);
    return {1'b0, 1'(((index + phase) % 7) == 0), raw};
  endfunction

  function automatic logic [15:0] record_word(int index, int phase, int source);
    return 16'((index * 97 + phase * 13 + source * 20011 + 1) & 16'hFFFF) | 16'h1;
  endfunction

  wire [15:0] al_word = aligned_word(tag_22[`EB_TAG_INDEX], tag_22[`EB_TAG_PHASE]);
  wire [15:0] sample_word = record_word(tag_24[`EB_TAG_INDEX], tag_24[`EB_TAG_PHASE], 0);
  wire [15:0] result_word = record_word(tag_79[`EB_TAG_INDEX], tag_79[`EB_TAG_PHASE], 1);

  eb_tag_chain #(
      .DEPTH(DEPTH)
  ) u_chain (
      .clk     (clk),
      .rst_n   (rst_n),
      .tag_in  (tag_0),
      .tag_taps(taps)
  );

  eb_playback #(
      .SLICE(SLICE)
  ) u_playback (
      .clk            (clk),
      .rst_n          (rst_n),
      .tag_20         (tag_20),
      .tag_22         (tag_22),
      .playback_enable(playback_enable),
      .playback_length(playback_length),
      .cfg_write      (cfg_write),
      .cfg_read       (cfg_read),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_wstrb      (cfg_wstrb),
      .cfg_rdata      (playback_rdata),
      .al_raw         (al_word[13:0]),
      .al_mask        (al_word[14]),
      .pb_raw         (pb_raw),
      .pb_mask        (pb_mask),
      .pb_played      (pb_played)
  );

  eb_spy #(
      .SLICE(SLICE)
  ) u_spy (
      .clk              (clk),
      .rst_n            (rst_n),
      .tag_22           (tag_22),
      .tag_24           (tag_24),
      .tag_79           (tag_79),
      .sample_word      (sample_word),
      .result_word      (result_word),
      .spy_source       (spy_source),
      .spy_on_accept    (spy_on_accept),
      .spy_on_test_pulse(spy_on_test_pulse),
      .spy_post         (spy_post),
      .spy_trigger      (spy_trigger),
      .spy_arm          (spy_arm),
      .acc_valid        (acc_valid),
      .tp_fire          (tp_fire),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (spy_rdata)
  );

  // ---------------------------------------------------------------------
  // inputs as the DUT sampled them at the last rising edge
  // ---------------------------------------------------------------------
  bit        s_rst_n;
  bit        s_cfg_write;
  bit        s_cfg_read;
  bit [11:0] s_cfg_addr;
  bit [31:0] s_cfg_wdata;
  bit [ 3:0] s_cfg_wstrb;
  bit        s_spy_source;
  bit        s_spy_on_accept;
  bit        s_spy_on_test_pulse;
  bit [ 7:0] s_spy_post;
  bit        s_spy_trigger;
  bit        s_spy_arm;
  bit        s_acc_valid;
  bit        s_tp_fire;

  always @(posedge clk) begin
    s_rst_n = rst_n;
    s_cfg_write = cfg_write;
    s_cfg_read = cfg_read;
    s_cfg_addr = cfg_addr;
    s_cfg_wdata = cfg_wdata;
    s_cfg_wstrb = cfg_wstrb;
    s_spy_source = spy_source;
    s_spy_on_accept = spy_on_accept;
    s_spy_on_test_pulse = spy_on_test_pulse;
    s_spy_post = spy_post;
    s_spy_trigger = spy_trigger;
    s_spy_arm = spy_arm;
    s_acc_valid = acc_valid;
    s_tp_fire = tp_fire;
  end

  // ---------------------------------------------------------------------
  // timing source
  // ---------------------------------------------------------------------
  typedef struct {
    bit valid;
    bit commit;
    int phase;
    int crossing;
    int index;
    int serial;
  } tag_t;

  typedef struct {
    bit enable;
    int length;
  } playback_setting_t;

  tag_t              tag_hist     [HISTORY];
  int                g_phase;
  int                g_crossing;
  int                g_index;
  int                g_serial = 0;
  bit                g_commit;
  bit                commit_arm;
  bit                bcr_request;
  playback_setting_t g_playback;
  playback_setting_t playback_of  [int];

  function automatic logic [`EB_TAG_W-1:0] tag_encode(tag_t t);
    logic [`EB_TAG_W-1:0] v;
    v = '0;
    v[`EB_TAG_PHASE] = 4'(t.phase);
    v[`EB_TAG_CROSSING] = 12'(t.crossing);
    v[`EB_TAG_INDEX] = 12'(t.index);
    v[`EB_TAG_ORBIT_START] = (t.crossing == 0);
    v[`EB_TAG_COMMIT] = t.commit;
    v[`EB_TAG_SYNC] = 1'b1;
    v[`EB_TAG_VALID] = t.valid;
    return v;
  endfunction

  // Crossing numbers restart at 0 at the orbit end or, like a first BCR, at
  // once from any phase. Settings of a commit hold from its crossing on.
  task automatic source_edge();
    tag_t t;
    bit   start;
    for (int k = HISTORY - 1; k > 0; k--) tag_hist[k] = tag_hist[k-1];
    start = 0;
    if (!s_rst_n) begin
      g_phase = 0;
      g_crossing = 0;
      g_index = 0;
      g_commit = 0;
      g_playback = '{enable: 0, length: 0};
      g_serial++;
      start = 1;
      for (int k = 0; k < HISTORY; k++) tag_hist[k] = '{default: 0};
    end else if (bcr_request) begin
      bcr_request = 0;
      g_phase = 0;
      g_crossing = 0;
      g_index = (g_index + 1) % 4096;
      g_commit = 0;
      g_serial++;
      start = 1;
    end else if (g_phase == 14) begin
      g_phase = 0;
      g_index = (g_index + 1) % 4096;
      g_serial++;
      start = 1;
      if (g_crossing == ORBIT - 1) begin
        g_crossing = 0;
        g_commit   = commit_arm;
        commit_arm = 0;
      end else begin
        g_crossing++;
        g_commit = 0;
      end
    end else begin
      g_phase++;
    end
    if (start) begin
      if (g_commit) g_playback = '{enable: playback_enable, length: playback_length};
      playback_of[g_serial] = g_playback;
    end
    t.valid = rst_n;
    t.commit = g_commit;
    t.phase = g_phase;
    t.crossing = g_crossing;
    t.index = g_index;
    t.serial = g_serial;
    tag_hist[0] = t;
    tag_body = tag_encode(t);
  endtask

  // ---------------------------------------------------------------------
  // reference model
  // ---------------------------------------------------------------------
  typedef enum int {
    RING_WAIT,
    RING_RUN,
    RING_FROZEN
  } ring_mode_t;

  typedef struct {
    bit valid;
    int word;
    int slot;
    logic [15:0] data;
    logic [1:0] bytes;
  } playback_write_t;

  // playback
  logic            [15:0] m_playback_mem        [CROSSINGS] [16];
  logic            [15:0] m_played              [int];
  int                     m_playback_addr;
  playback_write_t        m_held;

  // spy
  ring_mode_t             m_mode;
  bit                     m_wait_commit;
  bit                     m_triggered;
  int                     m_remaining;
  int                     m_ring_index          [CROSSINGS];
  int                     m_ring_source         [CROSSINGS];
  int                     m_newest;
  int                     m_spy_addr;
  bit                     m_source;
  bit                     m_on_accept;
  bit                     m_on_test_pulse;
  int                     m_post;
  logic            [31:0] m_rdata;

  int                     errors = 0;
  int                     played_words = 0;
  int                     played_flags = 0;
  int                     passed_words = 0;
  int                     settling_words = 0;
  int                     held_writes = 0;
  int                     spy_data_reads = 0;
  int                     spy_nonzero_reads = 0;
  int                     freezes = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  function automatic int next_addr(int addr);
    int crossing;
    int channel;
    crossing = addr / 16;
    channel  = addr % 16;
    if (channel >= CHANNELS - 1) return ((crossing + 1) % CROSSINGS) * 16;
    return addr + 1;
  endfunction

  task automatic spy_reset();
    m_mode = RING_WAIT;
    m_wait_commit = 0;
    m_triggered = 0;
    m_remaining = 0;
    for (int s = 0; s < CROSSINGS; s++) m_ring_index[s] = -1;
    m_newest = 0;
    m_spy_addr = 0;
    m_source = 0;
    m_on_accept = 0;
    m_on_test_pulse = 0;
    m_post = POST_DEFAULT;
  endtask

  // RAM contents survive a reset
  task automatic model_reset();
    m_playback_addr = 0;
    m_held.valid = 0;
    m_rdata = 0;
    spy_reset();
  endtask

  function automatic logic [15:0] spy_read(int addr);
    int slot;
    int channel;
    channel = addr % 16;
    if (m_mode != RING_FROZEN || channel >= CHANNELS) return 0;
    slot = (m_newest + 1 + addr / 16) % CROSSINGS;
    if (m_ring_index[slot] < 0) return 0;
    return record_word(m_ring_index[slot], channel, m_ring_source[slot]);
  endfunction

  function automatic logic [31:0] model_read(logic [11:0] addr);
    if (addr[11:8] != SLICE || addr[7:4] != LANE_SLOT) return 0;
    case (addr[3:0])
      WORD_SPY_ADDR: return 32'(m_spy_addr);
      WORD_SPY_DATA: return {16'd0, spy_read(m_spy_addr)};
      WORD_PLAYBACK_ADDR: return 32'(m_playback_addr);
      default: return 0;
    endcase
  endfunction

  // playback of cycle t-1: reads of tap 20, then the held software write
  task automatic playback_cycle();
    tag_t t;
    playback_setting_t setting;
    int position;
    int read_word;
    bit reading;
    bit lane_write;

    t = tag_hist[20];
    reading = 0;
    if (t.valid && (t.phase % 4) == 0 && playback_of.exists(t.serial)) begin
      setting = playback_of[t.serial];
      if (setting.enable) begin
        position  = t.crossing % (setting.length + 1);
        reading   = 1;
        read_word = position * 4 + t.phase / 4;
        for (int c = t.phase; c < t.phase + 4; c++) begin
          m_played[t.serial*16+c] = m_playback_mem[position][c];
        end
      end
    end

    // a software write waits while the playback reads its RAM word
    if (m_held.valid) begin
      if (reading && read_word == m_held.word) begin
        held_writes++;
      end else begin
        if (m_held.bytes[0])
          m_playback_mem[m_held.word/4][(m_held.word%4)*4+m_held.slot][7:0] = m_held.data[7:0];
        if (m_held.bytes[1])
          m_playback_mem[m_held.word/4][(m_held.word%4)*4+m_held.slot][15:8] = m_held.data[15:8];
        m_held.valid = 0;
      end
    end

    lane_write = s_cfg_write && s_cfg_addr[11:8] == SLICE && s_cfg_addr[7:4] == LANE_SLOT;
    if (lane_write && s_cfg_addr[3:0] == WORD_PLAYBACK_DATA) begin
      check(!m_held.valid, "test bench wrote PLAYBACK_DATA while a write was held");
      m_held.valid = 1;
      m_held.word = (m_playback_addr / 16) * 4 + (m_playback_addr % 16) / 4;
      m_held.slot = m_playback_addr % 4;
      m_held.data = s_cfg_wdata[15:0];
      m_held.bytes = s_cfg_wstrb[1:0];
      m_playback_addr = next_addr(m_playback_addr);
    end else if (lane_write && s_cfg_addr[3:0] == WORD_PLAYBACK_ADDR) begin
      if (s_cfg_wstrb[0]) m_playback_addr = (m_playback_addr & 32'h100) | s_cfg_wdata[7:0];
      if (s_cfg_wstrb[1]) m_playback_addr = (m_playback_addr & 32'h0FF) | (s_cfg_wdata[8] << 8);
    end
  endtask

  // spy of cycle t-1: crossing start, trigger, arm or source change, load
  task automatic spy_cycle();
    tag_t t;
    tag_t load_tag;
    bit   trigger;
    bit   load;
    bit   source_change;
    bit   lane;
    int   slot;

    lane = s_cfg_addr[11:8] == SLICE && s_cfg_addr[7:4] == LANE_SLOT;
    if (s_cfg_read && lane && s_cfg_addr[3:0] == WORD_SPY_DATA) m_spy_addr = next_addr(m_spy_addr);
    if (s_cfg_write && lane && s_cfg_addr[3:0] == WORD_SPY_ADDR) begin
      if (s_cfg_wstrb[0]) m_spy_addr = (m_spy_addr & 32'h100) | s_cfg_wdata[7:0];
      if (s_cfg_wstrb[1]) m_spy_addr = (m_spy_addr & 32'h0FF) | (s_cfg_wdata[8] << 8);
    end

    t = m_source ? tag_hist[79] : tag_hist[24];
    if (t.valid && t.phase == 0 && m_mode != RING_FROZEN &&
        (m_mode == RING_RUN || !m_wait_commit || t.commit)) begin
      if (m_mode == RING_RUN && m_triggered && m_remaining == 0) begin
        m_mode = RING_FROZEN;
        m_triggered = 0;
        freezes++;
      end else begin
        if (m_mode == RING_RUN && m_triggered) m_remaining--;
        m_mode = RING_RUN;
        m_wait_commit = 0;
        slot = t.index % CROSSINGS;
        m_ring_index[slot] = t.index;
        m_ring_source[slot] = m_source;
        m_newest = slot;
      end
    end

    trigger = s_spy_trigger || (m_on_accept && s_acc_valid) || (m_on_test_pulse && s_tp_fire);
    load_tag = tag_hist[22];
    load = load_tag.valid && load_tag.commit && load_tag.phase == 0;
    source_change = load && (s_spy_source != m_source);
    if (s_spy_arm || source_change) begin
      m_mode = RING_WAIT;
      m_wait_commit = source_change;
      for (int s = 0; s < CROSSINGS; s++) m_ring_index[s] = -1;
      m_triggered = trigger;
      m_remaining = m_post;
    end else if (trigger && !m_triggered && m_mode != RING_FROZEN) begin
      m_triggered = 1;
      m_remaining = m_post;
    end
    if (load) begin
      m_source = s_spy_source;
      m_on_accept = s_spy_on_accept;
      m_on_test_pulse = s_spy_on_test_pulse;
      m_post = s_spy_post;
    end
  endtask

  // one rising edge: the model moves from cycle t-1 to cycle t
  task automatic model_edge();
    if (!s_rst_n) begin
      model_reset();
      return;
    end
    m_rdata = s_cfg_read ? model_read(s_cfg_addr) : 0;
    if (s_cfg_read && s_cfg_addr == {4'(SLICE), 4'(LANE_SLOT), 4'(WORD_SPY_DATA)}) begin
      spy_data_reads++;
      if (m_rdata != 0) spy_nonzero_reads++;
    end
    playback_cycle();
    spy_cycle();
  endtask

  // Crossings started at tap 22 since reset, this one included. The tags of
  // this testbench are synchronized from reset, so the first two crossings
  // are those that the first BCR leaves masked in the chip.
  int settle_starts = 0;

  // outputs of cycle t
  task automatic check_outputs();
    tag_t t;
    logic [15:0] expected;
    bit played;
    t = tag_hist[22];
    if (!rst_n) settle_starts = 0;
    else if (t.valid && t.phase == 0 && settle_starts < 3) settle_starts++;
    if (rst_n && t.valid) begin
      expected = aligned_word(t.index, t.phase);
      if (playback_of[t.serial].enable) begin
        check(m_played.exists(t.serial * 16 + t.phase), "played word was read");
        expected = m_played[t.serial*16+t.phase];
        played_words++;
      end else begin
        passed_words++;
      end
      if (settle_starts < 3) begin
        expected[14] = 1'b1;
        settling_words++;
      end
      check({pb_mask, pb_raw} == expected[14:0], $sformatf(
            "crossing %0d channel %0d: word %h, expected %h",
            t.crossing,
            t.phase,
            {
              pb_mask, pb_raw
            },
            expected[14:0]
            ));
    end
    if (rst_n) begin
      check(cfg_rdata == m_rdata, $sformatf("cfg read %h expected %h", cfg_rdata, m_rdata));
    end

    // played flag of the sample at offset 24
    t = tag_hist[24];
    played = t.valid && playback_of.exists(t.serial) && playback_of[t.serial].enable;
    if (rst_n) begin
      if (played) played_flags++;
      check(pb_played == played, $sformatf(
            "crossing %0d channel %0d: pb_played %0d, expected %0d",
            t.crossing,
            t.phase,
            pb_played,
            played
            ));
    end
    if (tag_hist[79].valid) check(tag_79 == tag_encode(tag_hist[79]), "tag tap 79");
  endtask

  // reset changes at the falling edge, so that the tag source knows it
  always @(negedge clk) begin
    rst_n = run_request;
    model_edge();
    source_edge();
    check_outputs();
  end

  // ---------------------------------------------------------------------
  // stimulus, always a little after the falling edge
  // ---------------------------------------------------------------------
  task automatic next_cycle();
    @(negedge clk);
    #0.2;
  endtask

  task automatic cycles(int n);
    repeat (n) next_cycle();
  endtask

  task automatic wait_state(int crossing, int phase);
    int guard = 0;
    do begin
      next_cycle();
      guard++;
      if (guard > 100000) $fatal(1, "timeout");
    end while (!(g_crossing == crossing && g_phase == phase));
  endtask

  task automatic lane_write(int word, logic [31:0] data, logic [3:0] strb);
    cfg_write = 1;
    cfg_addr  = {4'(SLICE), 4'(LANE_SLOT), 4'(word)};
    cfg_wdata = data;
    cfg_wstrb = strb;
    next_cycle();
    cfg_write = 0;
    cycles(WRITE_SPACING - 1);
  endtask

  task automatic lane_read(int slice_id, int word, output logic [31:0] data);
    cfg_read = 1;
    cfg_addr = {4'(slice_id), 4'(LANE_SLOT), 4'(word)};
    next_cycle();
    cfg_read = 0;
    data = cfg_rdata;
    next_cycle();
  endtask

  task automatic pulse(ref logic signal);
    signal = 1;
    next_cycle();
    signal = 0;
  endtask

  // returns in the first cycle after reset
  task automatic do_reset();
    run_request = 0;
    cycles(3);
    run_request = 1;
    next_cycle();
  endtask

  // commit at the next orbit boundary, then wait out the hold-off
  task automatic commit();
    commit_arm = 1;
    wait_state(0, 0);
    cycles(130);
  endtask

  // A write that meets the playback read of its own RAM word. With
  // back_to_back set, a second write follows at once and must trip the
  // lost-write assertion.
  task automatic aimed_write(int target, logic [15:0] data, bit back_to_back = 0);
    tag_t t;
    playback_setting_t setting;
    int guard = 0;
    lane_write(WORD_PLAYBACK_ADDR, 32'(target), 4'h3);
    forever begin
      t = tag_hist[19];
      if (t.valid && t.phase % 4 == 0 && playback_of.exists(t.serial)) begin
        setting = playback_of[t.serial];
        if (setting.enable && (t.crossing % (setting.length + 1)) == target / 16 &&
            t.phase / 4 == (target % 16) / 4)
          break;
      end
      next_cycle();
      guard++;
      if (guard > 20000) $fatal(1, "aimed write found no read");
    end
    if (back_to_back) begin
      cfg_write = 1;
      cfg_addr  = {4'(SLICE), 4'(LANE_SLOT), 4'(WORD_PLAYBACK_DATA)};
      cfg_wdata = {16'hDEAD, data};
      cfg_wstrb = 4'hF;
      next_cycle();
    end
    lane_write(WORD_PLAYBACK_DATA, {16'hDEAD, data}, 4'hF);
  endtask

  task automatic read_ring();
    logic [31:0] value;
    lane_write(WORD_SPY_ADDR, 32'd0, 4'h3);
    for (int k = 0; k < CROSSINGS * CHANNELS; k++) lane_read(SLICE, WORD_SPY_DATA, value);
    lane_read(SLICE, WORD_SPY_ADDR, value);
    check(value == 0, $sformatf("SPY_ADDR after a full ring read %h", value));
  endtask

  task automatic wait_frozen();
    int guard = 0;
    while (m_mode != RING_FROZEN) begin
      next_cycle();
      guard++;
      if (guard > 100000) $fatal(1, "ring never froze");
    end
  endtask

  // spy settings through a commit
  task automatic spy_config(bit source, bit on_accept, bit on_test_pulse, int post);
    spy_source = source;
    spy_on_accept = on_accept;
    spy_on_test_pulse = on_test_pulse;
    spy_post = 8'(post);
    commit();
  endtask

  logic [31:0] value;
  int          target;
  int          freezes_before;

  initial begin
    model_reset();
    void'($urandom(11));
    next_cycle();
    do_reset();

    // first cycle after reset: address registers read their reset values
    lane_read(SLICE, WORD_PLAYBACK_ADDR, value);
    check(value == 0, "PLAYBACK_ADDR after reset");
    lane_read(SLICE, WORD_SPY_ADDR, value);
    check(value == 0, "SPY_ADDR after reset");

    // load every playback word through the auto-incremented address
    for (int k = 0; k < CROSSINGS * CHANNELS; k++) begin
      lane_write(WORD_PLAYBACK_DATA, $urandom(), 4'h3);
    end
    lane_read(SLICE, WORD_PLAYBACK_ADDR, value);
    check(value == 0, $sformatf("PLAYBACK_ADDR wraps after crossing 31: %h", value));
    lane_write(WORD_PLAYBACK_ADDR, 32'h15F, 4'h3);
    lane_write(WORD_PLAYBACK_DATA, 32'h1234, 4'h3);
    lane_read(SLICE, WORD_PLAYBACK_ADDR, value);
    check(value == 32'h160, $sformatf("channel 15 steps to the next crossing: %h", value));
    lane_write(WORD_PLAYBACK_ADDR, 32'h3A, 4'h3);
    lane_write(WORD_PLAYBACK_DATA, 32'h5A5A, 4'h1);
    lane_write(WORD_PLAYBACK_DATA, 32'hA5A5, 4'h2);
    lane_write(WORD_PLAYBACK_ADDR, 32'hFFFF_013E, 4'h2);
    lane_read(SLICE, WORD_PLAYBACK_ADDR, value);
    check(value == 32'h13C, $sformatf("PLAYBACK_ADDR byte strobes: %h", value));
    lane_read(SLICE + 1, WORD_PLAYBACK_ADDR, value);
    check(value == 0, "other slice reads zero");
    cycles(200);

    // playback of length 1, 5 and 32, with commits in between
    playback_enable = 1;
    playback_length = 0;
    commit();
    repeat (2) wait_state(0, 0);
    playback_length = 4;
    commit();
    repeat (2) wait_state(0, 0);

    // a BCR cut in mid-crossing, then one in phase 0
    wait_state(17, 7);
    bcr_request = 1;
    wait_state(9, 14);
    bcr_request = 1;
    next_cycle();
    bcr_request = 1;
    repeat (2) wait_state(0, 0);

    playback_length = 31;
    commit();
    repeat (2) wait_state(0, 0);

    // software writes against playback reads of the same word
    if ($test$plusargs("plant_lost_write")) aimed_write(5 * 16 + 4, 16'h0BAD, 1);
    for (int k = 0; k < 40; k++) begin
      target = ($urandom() % CROSSINGS) * 16 + $urandom() % CHANNELS;
      aimed_write(target, $urandom());
    end
    for (int k = 0; k < 300; k++) begin
      lane_write(WORD_PLAYBACK_DATA, $urandom(), 4'(1 + $urandom() % 3));
      cycles($urandom() % 5);
    end
    repeat (2) wait_state(0, 0);

    // back to the aligned words
    playback_enable = 0;
    commit();
    repeat (2) wait_state(0, 0);
    check(held_writes >= 40, $sformatf("only %0d held writes", held_writes));

    // spy: reads return zero while recording
    lane_write(WORD_SPY_ADDR, 32'h00D, 4'h3);
    lane_read(SLICE, WORD_SPY_DATA, value);
    lane_read(SLICE, WORD_SPY_DATA, value);
    lane_read(SLICE, WORD_SPY_ADDR, value);
    check(value == 32'h010, $sformatf("SPY_ADDR increments past channel 14: %h", value));

    // post 0 on the sample words, command trigger
    spy_config(0, 0, 0, 0);
    cycles(7);
    freezes_before = freezes;
    pulse(spy_trigger);
    wait_frozen();
    read_ring();

    // a frozen ring ignores triggers until it is armed again
    pulse(spy_trigger);
    cycles(40);
    lane_write(WORD_SPY_ADDR, 32'h1F3, 4'h3);
    lane_read(SLICE, WORD_SPY_DATA, value);
    lane_write(WORD_SPY_ADDR, 32'h00F, 4'h3);
    lane_read(SLICE, WORD_SPY_DATA, value);
    check(value == 0, "channel 15 reads zero");
    lane_read(SLICE, WORD_SPY_ADDR, value);
    check(value == 32'h010, "channel 15 steps to the next crossing");

    // post 5 on an accept, which does not trigger before its enable
    pulse(spy_arm);
    pulse(acc_valid);
    pulse(tp_fire);
    cycles(100);
    lane_write(WORD_SPY_ADDR, 32'h1F0, 4'h3);
    lane_read(SLICE, WORD_SPY_DATA, value);
    check(value == 0 && m_mode == RING_RUN, "accept and test pulse ignored while disabled");
    spy_config(0, 1, 0, 5);
    cycles(3);
    pulse(acc_valid);
    wait_frozen();
    read_ring();

    // post 31 on a test pulse, armed and triggered again
    pulse(spy_arm);
    spy_config(0, 0, 1, 31);
    cycles(400);
    pulse(tp_fire);
    wait_frozen();
    read_ring();

    // result words: the source change restarts the ring at the commit crossing
    spy_config(1, 0, 0, 5);
    cycles(50);
    pulse(spy_trigger);
    wait_frozen();
    read_ring();

    // arm and trigger in one cycle, then a trigger before the first crossing
    spy_arm = 1;
    spy_trigger = 1;
    next_cycle();
    spy_arm = 0;
    spy_trigger = 0;
    wait_frozen();
    read_ring();
    wait_state(5, 5);
    pulse(spy_arm);
    cycles(2);
    pulse(spy_trigger);
    wait_frozen();
    read_ring();

    // an arm while the post count runs restarts the ring
    spy_config(0, 0, 0, 20);
    pulse(spy_arm);
    cycles(600);
    pulse(spy_trigger);
    cycles(150);
    pulse(spy_arm);
    cycles(700);
    pulse(spy_trigger);
    wait_frozen();
    read_ring();

    // reset while recording, and reads in the first cycle after it
    pulse(spy_arm);
    playback_enable = 1;
    playback_length = 6;
    commit();
    cycles(300);
    wait_state(3, 9);
    do_reset();
    lane_read(SLICE, WORD_SPY_DATA, value);
    check(value == 0, "SPY_DATA after reset");
    lane_read(SLICE, WORD_PLAYBACK_ADDR, value);
    check(value == 0, "PLAYBACK_ADDR after reset");
    spy_post   = 8'd2;
    spy_source = 1'b0;
    commit();
    pulse(spy_trigger);
    wait_frozen();
    read_ring();

    // reset while frozen
    do_reset();
    lane_read(SLICE, WORD_SPY_ADDR, value);
    check(value == 0, "SPY_ADDR in the first cycle after reset");
    cycles(200);
    lane_write(WORD_SPY_ADDR, 32'h1F0, 4'h3);
    lane_read(SLICE, WORD_SPY_DATA, value);
    check(value == 0 && m_mode == RING_RUN, "ring records after reset");

    $display("%0d played and %0d passed words, %0d played flags, %0d held writes, %0d freezes",
             played_words, passed_words, played_flags, held_writes, freezes);
    $display("%0d SPY_DATA reads, %0d with data", spy_data_reads, spy_nonzero_reads);
    check(freezes == 8, $sformatf("%0d freezes", freezes));
    check(spy_nonzero_reads > 2000, "enough spy words read");
    check(played_words > 20000, "enough played words");
    check(played_flags > 20000, "enough played flags");
    $display("%0d words masked in the two crossings after a reset", settling_words);
    check(settling_words > 0, "masked words after a reset seen");
    if (errors == 0) begin
      $display("PASS eb_spy_tb");
    end else begin
      $display("FAIL eb_spy_tb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
