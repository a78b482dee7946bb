// Directed test of eb_ped against a pedestal model written in the testbench
`include "eb_defs.vh"

// Helper functions take int channel numbers and whole register words.
/* verilator lint_off UNUSEDSIGNAL */

module eb_ped_tb;

  localparam int SLICE = 1;
  localparam int CHANNELS = 15;
  localparam int LATENCY = 2;
  localparam int CROSSINGS = 400;
  localparam int SECOND_COMMIT = 120;
  localparam int THIRD_COMMIT = 250;

  localparam logic [3:0] WORD_PED_CONFIG = 4'd1;
  localparam logic [3:0] WORD_PED_LOAD = 4'd2;
  localparam logic [3:0] WORD_PED_VALUE = 4'd3;
  localparam logic [3:0] WORD_PED_AVERAGE = 4'd4;
  localparam logic [3:0] WORD_ZS_THR = 4'd13;

  logic                      clk;
  logic                      rst_n;
  logic [     `EB_TAG_W-1:0] tag_22;
  logic [     `EB_RAW_W-1:0] al_raw;
  logic                      al_mask;
  logic                      cfg_write;
  logic                      cfg_read;
  logic [`EB_CFG_ADDR_W-1:0] cfg_addr;
  logic [              31:0] cfg_wdata;
  logic [               3:0] cfg_wstrb;
  logic [              31:0] cfg_rdata;
  logic [       `EB_D_W-1:0] ped_d;
  logic                      ped_mask;
  logic [     `EB_RAW_W-1:0] ped_raw;
  logic [              15:0] sample_word;
  logic                      setup_changed;
  logic [   `EB_PHASE_W-1:0] setup_channel;

  eb_ped #(
      .SLICE(SLICE)
  ) u_ped (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_22       (tag_22),
      .al_raw       (al_raw),
      .al_mask      (al_mask),
      .cfg_write    (cfg_write),
      .cfg_read     (cfg_read),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_wstrb    (cfg_wstrb),
      .cfg_rdata    (cfg_rdata),
      .ped_d        (ped_d),
      .ped_mask     (ped_mask),
      .ped_raw      (ped_raw),
      .sample_word  (sample_word),
      .setup_changed(setup_changed),
      .setup_channel(setup_channel)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model: shadow settings as written, active settings, tracker state
  typedef struct {
    int shift;
    int band;
    bit enable;
    int zs;
  } settings_t;

  settings_t shadow[CHANNELS];
  settings_t active[CHANNELS];
  int load_value[CHANNELS];
  bit load_armed[CHANNELS];
  longint pedestal[CHANNELS];
  longint average[CHANNELS];
  int tracked[CHANNELS];

  // expectations by cycle
  int cycle;
  logic [`EB_D_W-1:0] expect_d[int];
  logic [15:0] expect_word[int];
  string expect_what[int];
  bit read_pending;
  logic [31:0] read_expect;
  int errors;
  int checked;
  int setup_at[int];
  int setup_reports;
  int unchanged_commits;

  function automatic void model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      shadow[c] = '{shift: 0, band: 0, enable: 1'b0, zs: 0};
      active[c] = shadow[c];
      load_value[c] = 0;
      load_armed[c] = 1'b0;
      pedestal[c] = 0;
      average[c] = 0;
      tracked[c] = 0;
    end
  endfunction

  // floor of value / 2**shift without relying on a shift operator
  function automatic longint floor_divide(longint value, int shift);
    longint divisor;
    longint quotient;
    divisor  = longint'(1) << shift;
    quotient = value / divisor;
    if (value % divisor != 0 && value < 0) quotient -= 1;
    return quotient;
  endfunction

  // one crossing of one channel
  function automatic void model_sample(int c, int raw, bit mask, bit empty, bit commit,
                                       output int d, output bit above, output bit changed);
    changed = 1'b0;
    if (commit) begin
      changed = shadow[c].shift != active[c].shift || shadow[c].band != active[c].band ||
          shadow[c].enable != active[c].enable || load_armed[c];
      active[c] = shadow[c];
      if (load_armed[c]) begin
        pedestal[c] = longint'(load_value[c]);
        average[c] = 256 * longint'(load_value[c]);
        load_armed[c] = 1'b0;
      end
    end
    d = mask ? 0 : raw - int'(pedestal[c]);
    above = raw >= active[c].zs;
    if (empty && active[c].enable && !mask) begin
      tracked[c]++;
      average[c] = average[c] + floor_divide(256 * longint'(raw) - average[c], active[c].shift);
      if (average[c] - 256 * pedestal[c] > 256 * longint'(active[c].band)) pedestal[c]++;
      else if (average[c] - 256 * pedestal[c] < -256 * longint'(active[c].band)) pedestal[c]--;
    end
  endfunction

  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    if (expect_d.exists(cycle)) begin
      checked++;
      if (ped_d !== expect_d[cycle] || sample_word !== expect_word[cycle] ||
          ped_raw !== expect_word[cycle][13:0] || ped_mask !== expect_word[cycle][14]) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR cycle %0d %s: d %0d word %04h, expected d %0d word %04h",
              cycle,
              expect_what[cycle],
              $signed(
                  ped_d
              ),
              sample_word,
              $signed(
                  expect_d[cycle]
              ),
              expect_word[cycle]
          );
      end
      expect_d.delete(cycle);
      expect_word.delete(cycle);
      expect_what.delete(cycle);
    end
    if (setup_at.exists(cycle)) begin
      setup_reports++;
      if (setup_changed !== 1'b1 || setup_channel !== 4'(setup_at[cycle])) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR cycle %0d: setup_changed %0b channel %0d, expected a report of channel %0d",
              cycle,
              setup_changed,
              setup_channel,
              setup_at[cycle]
          );
      end
      setup_at.delete(cycle);
    end else if (setup_changed !== 1'b0) begin
      errors++;
      if (errors <= 20)
        $display(
            "ERROR cycle %0d: setup_changed for channel %0d without a changing commit",
            cycle,
            setup_channel
        );
    end
    if (read_pending) begin
      if (cfg_rdata !== read_expect) begin
        errors++;
        if (errors <= 20)
          $display("ERROR cycle %0d: cfg_rdata %08h, expected %08h", cycle, cfg_rdata, read_expect);
      end
    end else if (cfg_rdata !== 32'd0) begin
      errors++;
      if (errors <= 20)
        $display("ERROR cycle %0d: cfg_rdata %08h without a read", cycle, cfg_rdata);
    end
    read_pending = 1'b0;
    cfg_write = 1'b0;
    cfg_read = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_wstrb = '0;
    tag_22 = '0;
  endtask

  // a write to this slice, applied to the model by field and byte
  task automatic config_write(int slot, logic [3:0] word, logic [31:0] data, logic [3:0] strobes);
    next_cycle();
    cfg_write = 1'b1;
    cfg_addr  = {4'(SLICE), slot[3:0], word};
    cfg_wdata = data;
    cfg_wstrb = strobes;
    if (slot >= CHANNELS) return;
    case (word)
      WORD_PED_CONFIG: begin
        if (strobes[0]) shadow[slot].shift = int'(data[2:0]);
        if (strobes[1]) shadow[slot].band = int'(data[15:8]);
        if (strobes[2]) shadow[slot].enable = data[16];
      end
      WORD_PED_LOAD: begin
        if (strobes[0]) load_value[slot][7:0] = data[7:0];
        if (strobes[1]) load_value[slot][13:8] = data[13:8];
        load_armed[slot] = 1'b1;
      end
      WORD_ZS_THR: begin
        if (strobes[0]) shadow[slot].zs[7:0] = data[7:0];
        if (strobes[1]) shadow[slot].zs[13:8] = data[13:8];
      end
      default: ;
    endcase
  endtask

  task automatic config_read(int slice, int slot, logic [3:0] word);
    next_cycle();
    cfg_read = 1'b1;
    cfg_addr = {slice[3:0], slot[3:0], word};
    read_pending = 1'b1;
    read_expect = 32'd0;
    if (slice != SLICE || slot >= CHANNELS) return;
    case (word)
      WORD_PED_CONFIG:
      read_expect = {
        15'd0, shadow[slot].enable, 8'(shadow[slot].band), 5'd0, 3'(shadow[slot].shift)
      };
      WORD_PED_LOAD: read_expect = 32'(load_value[slot]);
      WORD_PED_VALUE: read_expect = 32'(pedestal[slot]);
      WORD_PED_AVERAGE: read_expect = 32'(average[slot]);
      WORD_ZS_THR: read_expect = 32'(shadow[slot].zs);
      default: read_expect = 32'd0;
    endcase
  endtask

  function automatic logic [`EB_TAG_W-1:0] make_tag(int phase, int crossing, bit empty, bit commit);
    logic [`EB_TAG_W-1:0] tag;
    tag = '0;
    tag[`EB_TAG_PHASE] = phase[3:0];
    tag[`EB_TAG_CROSSING] = crossing[11:0];
    tag[`EB_TAG_INDEX] = crossing[11:0];
    tag[`EB_TAG_EMPTY] = empty;
    tag[`EB_TAG_COMMIT] = commit;
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    return tag;
  endfunction

  // the sample of channel c in crossing x, one scenario per channel
  function automatic void stimulus(int c, int x, output int raw, output bit mask);
    mask = 1'b0;
    case (c)
      0: raw = 1000 + $urandom_range(0, 20) - 10;
      1: raw = 50;
      2: raw = 400;
      3: raw = 2000 + $urandom_range(0, 16) - 8;
      4: begin
        // masked samples far off would drag the tracker if they were used
        mask = ($urandom_range(0, 9) < 3);
        raw  = mask ? 16383 : 700 + $urandom_range(0, 4);
      end
      5: raw = 300;
      6: raw = (x < SECOND_COMMIT) ? 200 : 5003;
      7: raw = 2990;
      8: raw = 0;
      9: raw = 16383;
      default: begin
        mask = ($urandom_range(0, 19) == 0);
        raw  = $urandom_range(0, 16383);
      end
    endcase
  endfunction

  task automatic run_crossing(int x, bit empty, bit commit);
    for (int c = 0; c < CHANNELS; c++) begin
      int raw;
      bit mask;
      int d;
      bit above;
      bit changed;
      next_cycle();
      stimulus(c, x, raw, mask);
      tag_22  = make_tag(c, x, empty, commit);
      al_raw  = 14'(raw);
      al_mask = mask;
      model_sample(c, raw, mask, empty, commit, d, above, changed);
      if (changed) setup_at[cycle+1] = c;
      else if (commit) unchanged_commits++;
      expect_d[cycle+LATENCY] = 15'(d);
      expect_word[cycle+LATENCY] = {above, mask, 14'(raw)};
      expect_what[cycle+LATENCY] = $sformatf("channel %0d crossing %0d", c, x);
    end
  endtask

  task automatic setup(int c, int shift, int band, bit enable, int load, int zs);
    config_write(c, WORD_PED_CONFIG, {15'd0, enable, 8'(band), 5'd0, 3'(shift)}, 4'hF);
    if (load >= 0) config_write(c, WORD_PED_LOAD, 32'(load), 4'hF);
    config_write(c, WORD_ZS_THR, 32'(zs), 4'hF);
  endtask

  task automatic read_back_all();
    repeat (6) next_cycle();
    for (int c = 0; c < CHANNELS; c++) begin
      config_read(SLICE, c, WORD_PED_CONFIG);
      config_read(SLICE, c, WORD_PED_LOAD);
      config_read(SLICE, c, WORD_PED_VALUE);
      config_read(SLICE, c, WORD_PED_AVERAGE);
      config_read(SLICE, c, WORD_ZS_THR);
    end
    // other slices, the lane slot and foreign words stay silent
    config_read(SLICE + 1, 2, WORD_PED_VALUE);
    config_read(SLICE, 15, WORD_PED_CONFIG);
    config_read(SLICE, 3, 4'd5);
    next_cycle();
  endtask

  task automatic expect_equal(string what, longint value, longint expected);
    if (value != expected) begin
      errors++;
      $display("ERROR %s: %0d, expected %0d", what, value, expected);
    end
  endtask

  initial begin
    bit empty;
    void'($urandom(7));
    cycle = 0;
    errors = 0;
    checked = 0;
    rst_n = 1'b0;
    tag_22 = '0;
    al_raw = '0;
    al_mask = 1'b0;
    cfg_write = 1'b0;
    cfg_read = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_wstrb = '0;
    read_pending = 1'b0;
    setup_reports = 0;
    unchanged_commits = 0;
    model_reset();
    repeat (3) next_cycle();
    rst_n = 1'b1;

    // reset values, and p = 0 before any commit
    read_back_all();
    run_crossing(0, 1'b1, 1'b0);

    // scenarios: shift, band, enable, load (-1 none), zero-suppression threshold
    setup(0, 0, 0, 1'b0, 1000, 1010);
    setup(1, 0, 0, 1'b1, -1, 0);
    setup(2, 3, 2, 1'b1, 380, 400);
    setup(3, 7, 0, 1'b1, 2000, 16383);
    setup(4, 2, 0, 1'b1, 700, 0);
    setup(5, 2, 255, 1'b1, 100, 301);
    setup(6, 1, 1, 1'b1, 190, 0);
    setup(7, 1, 1, 1'b1, 3000, 2991);
    setup(8, 0, 0, 1'b0, 16383, 1);
    setup(9, 0, 0, 1'b0, 0, 16383);
    for (int c = 10; c < CHANNELS; c++)
    setup(c, $urandom_range(0, 7), $urandom_range(0, 20), 1'b1, $urandom_range(0, 16383),
          $urandom_range(0, 16383));

    // byte strobes on the shadows: band and enable kept, shift rewritten
    config_write(12, WORD_PED_CONFIG, 32'hFFFF_FF05, 4'b0001);
    config_write(13, WORD_ZS_THR, 32'h0000_3F00, 4'b0010);
    config_write(14, WORD_PED_LOAD, 32'h0000_00AB, 4'b0001);
    // the lane slot and the read-only words take no write
    config_write(15, WORD_PED_CONFIG, 32'h0001_0707, 4'hF);
    config_write(11, WORD_PED_VALUE, 32'h0000_1234, 4'hF);
    config_write(11, WORD_PED_AVERAGE, 32'h0001_2345, 4'hF);
    read_back_all();

    // empty crossings alternate in the first part, then every third
    for (int x = 1; x < CROSSINGS; x++) begin
      bit commit;
      empty  = (x < 100) ? (x % 2 == 1) : (x % 3 == 0);
      commit = (x == 1) || (x == SECOND_COMMIT) || (x == THIRD_COMMIT);
      run_crossing(x, empty, commit);

      // channel 1 has no band and no averaging, so p follows its empty crossings
      if (x == 60) expect_equal("channel 1 pedestal after 30 empty crossings", pedestal[1], 30);

      if (x == SECOND_COMMIT - 10) begin
        // a second load for channel 6 and new thresholds for channel 0
        config_write(6, WORD_PED_LOAD, 32'd5000, 4'hF);
        config_write(0, WORD_ZS_THR, 32'd995, 4'hF);
        config_write(2, WORD_PED_CONFIG, {15'd0, 1'b0, 8'd2, 5'd0, 3'd3}, 4'hF);
      end

      // writes of the values in force change nothing at the commit
      if (x == THIRD_COMMIT - 10) begin
        config_write(5, WORD_PED_CONFIG, {15'd0, 1'b1, 8'd255, 5'd0, 3'd2}, 4'hF);
        config_write(7, WORD_ZS_THR, 32'd100, 4'hF);
      end
    end

    // expected end states, independent of the model
    expect_equal("channel 1 pedestal", pedestal[1], 50);
    expect_equal("channel 5 pedestal held by the band", pedestal[5], 100);
    expect_equal("channel 8 pedestal", pedestal[8], 16383);
    if (pedestal[2] < 398 || pedestal[2] > 402) begin
      errors++;
      $display("ERROR channel 2 pedestal %0d not within the band of 400", pedestal[2]);
    end
    if (pedestal[4] < 700 || pedestal[4] > 705) begin
      errors++;
      $display("ERROR channel 4 pedestal %0d moved by masked samples", pedestal[4]);
    end
    if (pedestal[6] < 5001 || pedestal[6] > 5005) begin
      errors++;
      $display("ERROR channel 6 pedestal %0d after the load of 5000", pedestal[6]);
    end
    read_back_all();
    for (int c = 0; c < CHANNELS; c++)
    $display(
        "eb_ped_tb: channel %0d p %0d a %0d after %0d updates",
        c,
        pedestal[c],
        average[c],
        tracked[c]
    );

    // reset in mid-stream returns everything to zero
    run_crossing(CROSSINGS, 1'b1, 1'b0);
    next_cycle();
    rst_n = 1'b0;
    model_reset();
    expect_d.delete();
    expect_word.delete();
    expect_what.delete();
    setup_at.delete();
    next_cycle();
    rst_n = 1'b1;
    read_back_all();
    run_crossing(0, 1'b1, 1'b1);
    repeat (LATENCY + 1) next_cycle();

    if (expect_d.size() != 0) begin
      errors++;
      $display("ERROR %0d outputs never checked", expect_d.size());
    end
    if (setup_reports == 0 || unchanged_commits == 0) begin
      errors++;
      $display("ERROR setup reports %0d, unchanged commits %0d", setup_reports, unchanged_commits);
    end
    $display("eb_ped_tb: %0d samples checked, %0d setup reports, %0d unchanged commits", checked,
             setup_reports, unchanged_commits);
    if (errors != 0) $fatal(1, "FAIL eb_ped_tb: %0d errors", errors);
    $display("PASS eb_ped_tb");
    $finish;
  end

endmodule
