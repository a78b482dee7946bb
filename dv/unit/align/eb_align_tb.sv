// Directed self-checking test of eb_align: lock, skew sweep, coarse delay and
// its setup reports, parity masking, sticky flags and their clear rule, with
// RAM collision checks
`timescale 1ns / 1ps
`include "eb_defs.vh"

// The model computes in int, samples whole register words and updates its
// state with blocking assignments in clocked processes.
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off BLKSEQ */

module eb_align_tb;

  localparam int SLICE = 2;
  localparam int ORBIT = 40;
  localparam int CHANNELS = 15;
  localparam int HISTORY = 64;
  localparam int WRITE_DELAY = 2;

  logic clk;
  initial clk = 1'b0;
  always #1 clk = ~clk;

  // DUT inputs
  logic                     rst_n = 1'b0;
  logic [             15:0] lane_data = 16'd0;
  logic [    `EB_TAG_W-1:0] tag_body = '0;
  logic                     clear_flags = 1'b0;
  logic                     clear_counters = 1'b0;
  logic                     cfg_write = 1'b0;
  logic                     cfg_read = 1'b0;
  logic [             11:0] cfg_addr = 12'd0;
  logic [             31:0] cfg_wdata = 32'd0;
  logic [              3:0] cfg_wstrb = 4'd0;

  wire  [    `EB_TAG_W-1:0] tag_0;
  wire  [129*`EB_TAG_W-1:0] taps;
  wire  [             31:0] cfg_rdata;
  wire  [             13:0] al_raw;
  wire                      al_mask;
  wire                      lane_locked;
  wire                      lane_error;
  wire                      channel_error;
  wire                      setup_changed;
  wire  [  `EB_PHASE_W-1:0] setup_channel;

  assign tag_0 = {tag_body[`EB_TAG_W-1:`EB_TAG_VALID+1], rst_n, tag_body[`EB_TAG_VALID-1:0]};

  eb_tag_chain #(
      .DEPTH(128)
  ) u_chain (
      .clk     (clk),
      .rst_n   (rst_n),
      .tag_in  (tag_0),
      .tag_taps(taps)
  );

  wire [`EB_TAG_W-1:0] tag_20 = taps[20*`EB_TAG_W+:`EB_TAG_W];
  wire [`EB_TAG_W-1:0] tag_22 = taps[22*`EB_TAG_W+:`EB_TAG_W];

  eb_align #(
      .SLICE(SLICE)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_lane_data   (lane_data),
      .tag_0         (tag_0),
      .tag_20        (tag_20),
      .tag_22        (tag_22),
      .orbit_length  (12'(ORBIT - 1)),
      .clear_flags   (clear_flags),
      .clear_counters(clear_counters),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .cfg_rdata     (cfg_rdata),
      .al_raw        (al_raw),
      .al_mask       (al_mask),
      .lane_locked   (lane_locked),
      .lane_error    (lane_error),
      .channel_error (channel_error),
      .setup_changed (setup_changed),
      .setup_channel (setup_channel)
  );

  // ---------------------------------------------------------------------
  // inputs as the DUT sampled them at the last rising edge
  // ---------------------------------------------------------------------
  bit        s_rst_n;
  bit        s_clear_flags;
  bit        s_clear_counters;
  bit        s_cfg_write;
  bit        s_cfg_read;
  bit [11:0] s_cfg_addr;
  bit [31:0] s_cfg_wdata;
  bit [ 3:0] s_cfg_wstrb;

  always @(posedge clk) begin
    s_rst_n = rst_n;
    s_clear_flags = clear_flags;
    s_clear_counters = clear_counters;
    s_cfg_write = cfg_write;
    s_cfg_read = cfg_read;
    s_cfg_addr = cfg_addr;
    s_cfg_wdata = cfg_wdata;
    s_cfg_wstrb = cfg_wstrb;
  end

  // ---------------------------------------------------------------------
  // timing source and lane source
  // ---------------------------------------------------------------------
  typedef struct {
    bit valid;
    bit sync;
    bit commit;
    int phase;
    int crossing;
    int index;
    int abs;
  } tag_t;

  typedef struct {
    logic [15:0] word;
    int abs;
    int channel;
  } lane_word_t;

  int         g_phase;
  int         g_crossing;
  int         g_abs;
  bit         g_sync;
  bit         g_commit;
  bit         sync_arm;
  bit         commit_arm;
  int         skew;
  int         seed = 7;

  tag_t       tag_hist        [HISTORY];
  lane_word_t nominal_hist    [HISTORY];
  lane_word_t arrival_hist    [HISTORY];
  tag_t       arrival_tag_hist[HISTORY];

  // lane source faults, keyed by absolute crossing * 16 + channel
  bit         parity_flip     [int];
  bit         marker_drop     [int];
  bit         marker_extra    [int];

  function automatic lane_word_t nominal_word(tag_t t);
    lane_word_t w;
    logic [13:0] raw;
    bit marker;
    int key;
    key = t.abs * 16 + t.phase;
    raw = 14'((t.abs * 173 + t.phase * 29 + seed * 1031) & 14'h3FFF);
    marker = (t.crossing == 0 && t.phase == 0 && !marker_drop.exists(t.abs)) ||
        marker_extra.exists(key);
    w.word = {1'b0, marker, raw};
    w.word[15] = ^w.word[14:0];
    if (parity_flip.exists(key)) w.word[15] = ~w.word[15];
    w.abs = t.abs;
    w.channel = t.phase;
    return w;
  endfunction

  // ---------------------------------------------------------------------
  // reference model of the lane
  // ---------------------------------------------------------------------
  typedef struct {
    logic [13:0] raw;
    bit mask;
  } record_t;

  typedef struct {
    bit valid;
    bit locked;
    bit parity_error;
    int abs;
    int channel;
    logic [13:0] raw;
  } evaluated_t;

  int                m_state;  // 0 unlocked, 1 check, 2 locked
  int                m_skew;
  bit                m_sticky                                  [CHANNELS];
  bit                m_lane_sticky;
  int                m_parity_count;
  int                m_marker_count;
  bit                m_marker_error_pending;
  int                m_delay_shadow                            [CHANNELS];
  int                m_delay_active                            [CHANNELS];
  bit                m_soft_shadow                             [CHANNELS];
  bit                m_soft_active                             [CHANNELS];
  evaluated_t        m_evaluated;
  record_t           records                                   [int];
  logic       [31:0] m_rdata;

  int                errors;
  int                compared_words = 0;
  int                unmasked_words = 0;
  int                collisions = 0;
  int                lane_errors_seen = 0;
  bit                m_setup_expect = 0;
  int                m_setup_channel = 0;
  int                setup_reports = 0;
  int                unchanged_commits = 0;

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors < 30) $display("ERROR %0t skew %0d: %s", $time, skew, what);
    end
  endtask

  task automatic model_reset();
    m_state = 0;
    m_skew = 0;
    m_lane_sticky = 0;
    m_parity_count = 0;
    m_marker_count = 0;
    m_marker_error_pending = 0;
    m_evaluated.valid = 0;
    m_rdata = 0;
    for (int c = 0; c < CHANNELS; c++) begin
      m_sticky[c] = 0;
      m_delay_shadow[c] = 0;
      m_delay_active[c] = 0;
      m_soft_shadow[c] = 0;
      m_soft_active[c] = 0;
    end
    records.delete();
  endtask

  function automatic logic [31:0] model_read(logic [11:0] addr);
    int slot;
    int word;
    slot = addr[7:4];
    word = addr[3:0];
    if (addr[11:8] != SLICE) return 0;
    if (slot == 15) begin
      case (word)
        0: return {24'd0, 4'(m_skew), 2'd0, 2'(m_state)};
        1: return {16'(m_marker_count), 16'(m_parity_count)};
        2: return {31'd0, m_lane_sticky};
        default: return 0;
      endcase
    end
    if (word == 0) return {23'd0, m_soft_shadow[slot], 4'd0, 4'(m_delay_shadow[slot])};
    if (word == 15) return {30'd0, m_soft_active[slot], m_sticky[slot]};
    return 0;
  endfunction

  // one rising edge of the DUT: the model moves from cycle t-1 to cycle t
  task automatic model_edge();
    evaluated_t e;
    lane_word_t arrived;
    tag_t arrived_tag;
    bit marker, expected, error, clear;
    int slot;

    if (!s_rst_n) begin
      model_reset();
      return;
    end

    // configuration read of cycle t-1 answers in cycle t
    m_rdata = s_cfg_read ? model_read(s_cfg_addr) : 0;

    // write stage: the word evaluated in the previous cycle is written now
    e = m_evaluated;
    if (e.valid && e.locked) begin
      record_t r;
      r.raw = e.raw;
      r.mask = e.parity_error || m_sticky[e.channel];
      records[e.abs*16+e.channel] = r;
      if (e.parity_error && m_parity_count < 65535) m_parity_count++;
    end
    for (int c = 0; c < CHANNELS; c++) begin
      clear = s_clear_flags || (s_cfg_write && s_cfg_addr == {4'(SLICE), 4'(c), 4'd15} &&
                                s_cfg_wstrb[0] && s_cfg_wdata[0]);
      m_sticky[c] = (m_sticky[c] && !clear) || (e.valid && e.locked && e.parity_error && e.channel == c);
    end
    clear = s_clear_flags || (s_cfg_write && s_cfg_addr == {4'(SLICE), 4'd15, 4'd2} && s_cfg_wstrb[0] &&
                              s_cfg_wdata[0]);
    m_lane_sticky = (m_lane_sticky && !clear) || m_marker_error_pending;
    if (m_marker_error_pending && m_marker_count < 65535) m_marker_count++;
    if (s_clear_counters) begin
      m_parity_count = 0;
      m_marker_count = 0;
    end

    // lock evaluation of the word that arrived in cycle t-2
    arrived = arrival_hist[1];
    arrived_tag = arrival_tag_hist[1];
    marker = arrived.word[14];
    error = 0;
    if (!arrived_tag.sync) begin
      m_state = 0;
    end else if (m_state == 0) begin
      if (marker && arrived_tag.crossing == 0) begin
        m_state = 1;
        m_skew  = arrived_tag.phase;
      end else if (marker) begin
        error = 1;
      end
    end else begin
      expected = (arrived_tag.crossing == 0) && (arrived_tag.phase == m_skew);
      if (marker && expected) m_state = 2;
      else if (marker || expected) begin
        m_state = 0;
        error   = 1;
      end
    end
    m_marker_error_pending = error;
    if (error) lane_errors_seen++;
    m_evaluated.valid = arrived_tag.valid;
    m_evaluated.locked = (m_state == 2);
    m_evaluated.parity_error = ^arrived.word;
    m_evaluated.abs = arrived.abs;
    m_evaluated.channel = arrived.channel;
    m_evaluated.raw = arrived.word[13:0];

    // shadow writes and commit of the channel in phase at offset 22
    if (s_cfg_write && s_cfg_addr[11:8] == SLICE && s_cfg_addr[7:4] != 15 && s_cfg_addr[3:0] == 0) begin
      slot = s_cfg_addr[7:4];
      if (s_cfg_wstrb[0]) m_delay_shadow[slot] = s_cfg_wdata[3:0];
      if (s_cfg_wstrb[1]) m_soft_shadow[slot] = s_cfg_wdata[8];
    end
    if (tag_hist[22].valid && tag_hist[22].commit) begin
      m_delay_active[tag_hist[22].phase] = m_delay_shadow[tag_hist[22].phase];
      m_soft_active[tag_hist[22].phase]  = m_soft_shadow[tag_hist[22].phase];
    end
  endtask

  function automatic logic [`EB_TAG_W-1:0] tag_encode(tag_t t);
    logic [`EB_TAG_W-1:0] v;
    v = '0;
    v[`EB_TAG_PHASE] = 4'(t.phase);
    v[`EB_TAG_CROSSING] = 12'(t.crossing);
    v[`EB_TAG_INDEX] = 12'(t.index);
    v[`EB_TAG_ORBIT_START] = (t.crossing == 0);
    v[`EB_TAG_COMMIT] = t.commit;
    v[`EB_TAG_SYNC] = t.sync;
    v[`EB_TAG_VALID] = t.valid;
    return v;
  endfunction

  // timing and lane sources for the next cycle
  task automatic source_edge();
    tag_t t;
    lane_word_t n;
    // histories move by one cycle
    for (int k = HISTORY - 1; k > 0; k--) begin
      tag_hist[k] = tag_hist[k-1];
      nominal_hist[k] = nominal_hist[k-1];
      arrival_hist[k] = arrival_hist[k-1];
      arrival_tag_hist[k] = arrival_tag_hist[k-1];
    end
    if (!s_rst_n) begin
      g_phase = 0;
      g_crossing = 0;
      g_abs = 0;
      g_sync = 0;
      g_commit = 0;
      for (int k = 0; k < HISTORY; k++) tag_hist[k] = '{default: 0};
    end else if (g_phase == 14) begin
      g_phase = 0;
      g_abs++;
      if (g_crossing == ORBIT - 1) begin
        g_crossing = 0;
        g_commit   = commit_arm;
        commit_arm = 0;
        if (sync_arm) g_sync = 1;
      end else begin
        g_crossing++;
        g_commit = 0;
      end
    end else begin
      g_phase++;
    end
    t.valid = rst_n;
    t.sync = g_sync;
    t.commit = g_commit;
    t.phase = g_phase;
    t.crossing = g_crossing;
    t.index = g_abs % 4096;
    t.abs = g_abs;
    tag_hist[0] = t;
    n = nominal_word(t);
    nominal_hist[0] = n;
    arrival_hist[0] = nominal_hist[skew];
    arrival_tag_hist[0] = t;

    tag_body = tag_encode(t);
    lane_data = arrival_hist[0].word;
  endtask

  // expected aligned word of cycle t
  task automatic check_outputs();
    tag_t t;
    int delay;
    bit soft_mask;
    int key;
    logic [13:0] raw;
    bit mask;

    t = tag_hist[22];
    raw = 0;
    mask = 1;
    if (rst_n && t.valid) begin
      delay = t.commit ? m_delay_shadow[t.phase] : m_delay_active[t.phase];
      soft_mask = t.commit ? m_soft_shadow[t.phase] : m_soft_active[t.phase];
      key = (t.abs - delay) * 16 + t.phase;
      if (t.abs - delay >= 0 && records.exists(key)) begin
        raw  = records[key].raw;
        mask = records[key].mask || soft_mask;
      end
    end
    if (rst_n && t.valid) begin
      compared_words++;
      if (!mask) unmasked_words++;
      check(al_raw == raw && al_mask == mask, $sformatf(
            "aligned word x%0d c%0d: raw %h mask %0d, expected %h %0d",
            t.abs,
            t.phase,
            al_raw,
            al_mask,
            raw,
            mask
            ));
    end
    if (rst_n) begin
      check(lane_locked == (m_state == 2), $sformatf(
            "lane_locked %0d state %0d", lane_locked, m_state));
      check(lane_error == m_lane_sticky, "lane error flag");
      check(channel_error == (m_sticky.or() != 0), "channel error flag");
      check(cfg_rdata == m_rdata, $sformatf("cfg read %h expected %h", cfg_rdata, m_rdata));
    end

    // setup report of the commit seen at tap 20 in the last cycle
    if (s_rst_n) begin
      if (m_setup_expect) setup_reports++;
      check(
          setup_changed == m_setup_expect &&
                (!m_setup_expect || setup_channel == 4'(m_setup_channel)),
          $sformatf(
          "setup_changed %0d channel %0d, expected %0d channel %0d",
          setup_changed,
          setup_channel,
          m_setup_expect,
          m_setup_channel
          ));
    end else check(!setup_changed, "setup_changed in reset");
    m_setup_expect  = 0;
    m_setup_channel = 0;
    if (tag_hist[20].valid && tag_hist[20].commit) begin
      m_setup_channel = tag_hist[20].phase;
      m_setup_expect  = m_delay_shadow[m_setup_channel] != m_delay_active[m_setup_channel];
      if (!m_setup_expect) unchanged_commits++;
    end

    // align RAM collision, also asserted by the RAM checker
    if (dut.u_ram.wr_en && dut.u_ram.rd_en && dut.u_ram.wr_addr == dut.u_ram.rd_addr) collisions++;

    // the chain taps follow the tag
    if (tag_hist[20].valid) check(tag_20 == tag_encode(tag_hist[20]), "tag tap 20");
    if (tag_hist[22].valid) check(tag_22 == tag_encode(tag_hist[22]), "tag tap 22");
  endtask

  always @(negedge clk) begin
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

  // the cycle in which word (absolute crossing, channel) is written
  task automatic wait_write_cycle(int abs, int channel);
    int offset;
    offset = channel + skew + WRITE_DELAY;
    do next_cycle(); while (!(g_abs == abs + offset / 15 && g_phase == offset % 15));
  endtask

  task automatic cfg_do_write(int slot, int word, logic [31:0] data, logic [3:0] strb);
    cfg_write = 1;
    cfg_addr  = {4'(SLICE), 4'(slot), 4'(word)};
    cfg_wdata = data;
    cfg_wstrb = strb;
    next_cycle();
    cfg_write = 0;
  endtask

  task automatic cfg_do_read(int slice_id, int slot, int word, output logic [31:0] data);
    cfg_read = 1;
    cfg_addr = {4'(slice_id), 4'(slot), 4'(word)};
    next_cycle();
    cfg_read = 0;
    data = cfg_rdata;
  endtask

  task automatic do_reset();
    rst_n = 0;
    cycles(3);
    rst_n = 1;
  endtask

  // commit at the next orbit boundary, returns in crossing 0
  task automatic commit_at_boundary();
    commit_arm = 1;
    wait_state(0, 0);
  endtask

  task automatic lock_lane();
    sync_arm = 1;
    repeat (3) wait_state(0, 0);
    cycles(20);
    check(lane_locked, "lane locked after two markers");
  endtask

  logic [31:0] value;
  int          fault_abs;

  initial begin
    model_reset();
    skew = 5;
    next_cycle();
    do_reset();

    // markers before the timing unit is synchronized are ignored
    repeat (2) wait_state(0, 0);
    check(!lane_locked && !lane_error, "no lock before sync");
    cfg_do_read(SLICE, 15, 0, value);
    check(value == 0, "unlocked before sync");

    // lock after two markers, with the state visible on the way
    sync_arm = 1;
    wait_state(0, 0);
    cycles(8);
    cfg_do_read(SLICE, 15, 0, value);
    check(value == {24'd0, 4'd5, 2'd0, 2'd1}, $sformatf("CHECK state with skew 5: %h", value));
    wait_state(0, 0);
    cycles(8);
    cfg_do_read(SLICE, 15, 0, value);
    check(value == {24'd0, 4'd5, 2'd0, 2'd2}, $sformatf("LOCKED state: %h", value));
    cfg_do_read(SLICE + 1, 15, 0, value);
    check(value == 0, "other slice reads zero");

    // skew sweep with a different coarse delay on every channel
    for (int s = 0; s < 15; s++) begin
      skew = s;
      seed = s + 11;
      sync_arm = 0;
      do_reset();
      for (int c = 0; c < CHANNELS; c++) cfg_do_write(c, 0, 32'((c * 7 + s) % 16), 4'h1);
      commit_at_boundary();
      lock_lane();
      repeat (2) wait_state(0, 0);
      // change the delays at a commit while running
      for (int c = 0; c < CHANNELS; c++) cfg_do_write(c, 0, 32'((c * 5 + s + 3) % 16), 4'h1);
      commit_at_boundary();
      repeat (2) wait_state(0, 0);
      check(!lane_error && !channel_error, "clean lane in the sweep");
    end
    check(collisions == 0, $sformatf("%0d align RAM collisions", collisions));

    // parity errors mask the word and set the sticky flag
    skew = 9;
    sync_arm = 0;
    do_reset();
    cfg_do_write(3, 0, 32'd2, 4'h1);
    commit_at_boundary();
    lock_lane();
    fault_abs = g_abs + 3;
    parity_flip[fault_abs*16+3] = 1;
    parity_flip[(fault_abs+1)*16+7] = 1;
    cycles(100);
    check(channel_error, "channel flag after parity error");
    cfg_do_read(SLICE, 3, 15, value);
    check(value == 32'd1, "CH_STATUS sticky");
    cfg_do_read(SLICE, 15, 1, value);
    check(value == 32'd2, $sformatf("parity counter %h", value));

    // a write without strobe 0 leaves the flag
    cfg_do_write(3, 15, 32'd1, 4'b0010);
    check(channel_error, "flag kept without strobe");
    // clear in the cycle in which channel 3 is written: that word stays masked
    fault_abs = g_abs + 2;
    wait_write_cycle(fault_abs, 3);
    cfg_do_write(3, 15, 32'd1, 4'h1);
    // clear one cycle before channel 7 is written: that word is the first clean one
    wait_write_cycle(fault_abs + 1, 7);
    wait_write_cycle(fault_abs + 2, 7 - 1);
    cfg_do_write(7, 15, 32'd1, 4'h1);
    cycles(40);
    check(!channel_error, "flags cleared");
    check(records[fault_abs*16+3].mask && !records[(fault_abs+1)*16+3].mask,
          "clear rule on channel 3");
    check(records[(fault_abs+1)*16+7].mask && !records[(fault_abs+2)*16+7].mask,
          "clear rule on channel 7");

    // a clear in the cycle of a new parity error leaves the flag set
    fault_abs = g_abs + 2;
    parity_flip[fault_abs*16+4] = 1;
    wait_write_cycle(fault_abs, 4);
    cfg_do_write(4, 15, 32'd1, 4'h1);
    cycles(30);
    cfg_do_read(SLICE, 4, 15, value);
    check(value == 32'd1, "flag kept by an error in the clear cycle");
    clear_flags = 1;
    next_cycle();
    clear_flags = 0;
    cycles(2);
    check(!channel_error, "clear_flags");

    // software mask from its commit on, without a flag
    cfg_do_write(6, 0, 32'h100, 4'h2);
    cfg_do_read(SLICE, 6, 0, value);
    check(value == 32'h100, "ALIGN shadow read-back");
    commit_at_boundary();
    wait_state(2, 0);
    cfg_do_read(SLICE, 6, 15, value);
    check(value == 32'd2, "software mask active");
    check(!channel_error, "software mask sets no flag");

    // missing marker: lane error and relock
    marker_drop[g_abs-g_crossing+ORBIT] = 1;
    repeat (2) wait_state(0, 0);
    cycles(30);
    check(lane_error && !lane_locked, "missing marker unlocks");
    cfg_do_read(SLICE, 15, 1, value);
    check(value[31:16] == 1, "marker error counter");
    wait_state(0, 0);
    cycles(30);
    check(lane_locked, "relock after a missing marker");

    // extra marker inside the orbit, marker outside the window while unlocked
    wait_state(0, 0);
    marker_extra[(g_abs+4)*16+0] = 1;
    marker_extra[(g_abs+6)*16+2] = 1;
    wait_state(20, 0);
    check(!lane_locked, "extra marker unlocks");
    cfg_do_read(SLICE, 15, 1, value);
    check(value[31:16] == 3, $sformatf("marker errors %0d", value[31:16]));
    cfg_do_write(15, 2, 32'd1, 4'h1);
    next_cycle();
    check(!lane_error, "lane flag cleared");
    repeat (3) wait_state(0, 0);
    cycles(30);
    check(lane_locked, "relock after an extra marker");

    // marker in crossing 0 at another phase while locked
    marker_extra[(g_abs-g_crossing+ORBIT)*16+3] = 1;
    repeat (2) wait_state(0, 0);
    check(!lane_locked, "marker at the wrong phase of crossing 0");
    repeat (2) wait_state(0, 0);
    cycles(30);
    check(lane_locked, "relock");

    // counter clear in the cycle of an increment
    fault_abs = g_abs + 2;
    parity_flip[fault_abs*16+0] = 1;
    wait_write_cycle(fault_abs, 0);
    clear_counters = 1;
    next_cycle();
    clear_counters = 0;
    cfg_do_read(SLICE, 15, 1, value);
    check(value == 0, $sformatf("counters cleared: %h", value));

    // reset in mid-traffic
    wait_state(15, 3);
    do_reset();
    check(!lane_locked, "unlocked after reset");
    lock_lane();
    repeat (2) wait_state(0, 0);

    $display("compared %0d aligned words, %0d unmasked, %0d lane errors, %0d RAM collisions",
             compared_words, unmasked_words, lane_errors_seen, collisions);
    $display("%0d setup reports, %0d commits of an unchanged delay", setup_reports,
             unchanged_commits);
    check(unmasked_words > 20000, "enough unmasked words compared");
    check(setup_reports > 0 && unchanged_commits > 0, "changed and unchanged commits seen");
    if (errors == 0) begin
      $display("PASS eb_align_tb");
    end else begin
      $display("FAIL eb_align_tb: %0d errors", errors);
      $fatal(1);
    end
    $finish;
  end

endmodule
