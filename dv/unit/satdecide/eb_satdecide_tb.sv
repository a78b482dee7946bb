// Identification path testbench: eb_peak, eb_sat, eb_decide and eb_cal
`include "eb_defs.vh"

// Testbench integers index arrays and carry bit fields, so many of their bits
// are never read.
/* verilator lint_off UNUSEDSIGNAL */
module eb_satdecide_tb;

  localparam int SLICE = 2;
  localparam int CHANNELS = 15;
  localparam int PHASES = 15;
  localparam int MAX_CROSSINGS = 420;
  localparam int MAX_CYCLES = MAX_CROSSINGS * PHASES + 200;
  localparam int MAX_EPOCHS = 6;
  localparam int HOLDOFF = 128;
  localparam int UNITS = 4;
  localparam int MAX_ERRORS = 20;

  localparam int OFF_SAT_IN = 24;
  localparam int OFF_FIR = 60;
  localparam int OFF_ID = 76;
  localparam int OFF_DECIDE = 78;
  localparam int OFF_RESULT = 79;

  // register words and the unit answering each
  localparam int WORD_PEAK = 8;
  localparam int WORD_SAT = 9;
  localparam int WORD_RANGE = 10;
  localparam int WORD_CAL = 11;
  localparam int WORD_CUT = 12;
  localparam int UNIT_PEAK = 0;
  localparam int UNIT_SAT = 1;
  localparam int UNIT_DECIDE = 2;
  localparam int UNIT_CAL = 3;

  localparam int OP_NONE = 0;
  localparam int OP_WRITE = 1;
  localparam int OP_READ = 2;

  // ---------------------------------------------------------------------------
  // DUT
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  logic cfg_write;
  logic cfg_read;
  logic [11:0] cfg_addr;
  logic [31:0] cfg_wdata;
  logic [3:0] cfg_wstrb;
  logic [31:0] rdata[UNITS];

  logic [`EB_TAG_W-1:0] tag_24;
  logic [`EB_TAG_W-1:0] tag_60;
  logic [`EB_TAG_W-1:0] tag_76;
  logic [`EB_TAG_W-1:0] tag_78;
  logic [13:0] ped_raw;
  logic [14:0] ped_d;
  logic ped_mask;
  logic [15:0] fir_y;
  logic fir_m5;
  logic [13:0] sat_code;
  logic [3:0] veto;
  logic [31:0] decision_table;

  logic peak;
  logic peak_mid;
  logic [15:0] peak_y;
  logic sat_now;
  logic sat_next;
  logic sat_pulse;
  logic dec_id;
  logic dec_peak;
  logic dec_sat;
  logic dec_satpulse;
  logic dec_mid;
  logic link_cand;
  logic link_veto_clear;
  logic [15:0] result_word;
  logic [9:0] tower_et;

  eb_peak #(
      .SLICE(SLICE)
  ) u_peak (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_write(cfg_write),
      .cfg_read (cfg_read),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_wstrb(cfg_wstrb),
      .cfg_rdata(rdata[UNIT_PEAK]),
      .tag_60   (tag_60),
      .fir_y    (fir_y),
      .fir_m5   (fir_m5),
      .peak     (peak),
      .peak_mid (peak_mid),
      .peak_y   (peak_y)
  );

  eb_sat #(
      .SLICE(SLICE)
  ) u_sat (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg_write(cfg_write),
      .cfg_read (cfg_read),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_wstrb(cfg_wstrb),
      .cfg_rdata(rdata[UNIT_SAT]),
      .tag_24   (tag_24),
      .ped_raw  (ped_raw),
      .ped_d    (ped_d),
      .ped_mask (ped_mask),
      .sat_code (sat_code),
      .veto     (veto),
      .sat_now  (sat_now),
      .sat_next (sat_next),
      .sat_pulse(sat_pulse)
  );

  eb_decide #(
      .SLICE(SLICE)
  ) u_decide (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (rdata[UNIT_DECIDE]),
      .tag_76           (tag_76),
      .peak             (peak),
      .peak_mid         (peak_mid),
      .peak_y           (peak_y),
      .sat_now          (sat_now),
      .sat_next         (sat_next),
      .sat_pulse        (sat_pulse),
      .decision_table   (decision_table),
      .veto             (veto),
      .dec_id           (dec_id),
      .dec_peak         (dec_peak),
      .dec_sat          (dec_sat),
      .dec_satpulse     (dec_satpulse),
      .dec_mid          (dec_mid),
      .m_link_cand      (link_cand),
      .m_link_veto_clear(link_veto_clear),
      .s_link_cand      (1'b0),
      .s_link_veto_clear(1'b0)
  );

  eb_cal #(
      .SLICE(SLICE)
  ) u_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_write   (cfg_write),
      .cfg_read    (cfg_read),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_wstrb   (cfg_wstrb),
      .cfg_rdata   (rdata[UNIT_CAL]),
      .tag_60      (tag_60),
      .fir_y       (fir_y),
      .tag_78      (tag_78),
      .dec_id      (dec_id),
      .dec_peak    (dec_peak),
      .dec_sat     (dec_sat),
      .dec_satpulse(dec_satpulse),
      .dec_mid     (dec_mid),
      .time_t      (5'd0),
      .time_ok     (1'b0),
      .result_word (result_word),
      .tower_et    (tower_et)
  );

  // ---------------------------------------------------------------------------
  // random numbers, xorshift so that a seed gives the same run everywhere
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int urange(int low, int high);
    return low + int'(rnd() % $unsigned(high - low + 1));
  endfunction

  function automatic bit chance(int percent);
    return int'(rnd() % 100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // run plan: orbit, commits and settings per epoch (epoch 0 is the reset state)
  int orbit_length;
  int crossings;  // crossings checked
  int stream_length;  // crossings with driven input
  int last_cycle;
  int num_epochs;
  int commit_crossing[MAX_EPOCHS];
  bit is_commit[MAX_CROSSINGS];
  int epoch_at[MAX_CROSSINGS + 8];

  // planned values, used to generate the writes and to aim the stimulus
  bit [31:0] plan_word[MAX_EPOCHS][CHANNELS][16];
  int plan_code[MAX_EPOCHS];
  int plan_veto[MAX_EPOCHS];
  bit [31:0] plan_table[MAX_EPOCHS];
  int global_cycle[MAX_EPOCHS];

  // values in force per epoch, taken from the register model at each commit
  int peak_threshold[MAX_EPOCHS][CHANNELS];
  int sat_low[MAX_EPOCHS][CHANNELS];
  int sat_high[MAX_EPOCHS][CHANNELS];
  int range_mid[MAX_EPOCHS][CHANNELS];
  int range_high[MAX_EPOCHS][CHANNELS];
  int cal_offset[MAX_EPOCHS][CHANNELS];
  int cal_slope[MAX_EPOCHS][CHANNELS];
  int noise_cut[MAX_EPOCHS][CHANNELS];
  int code_value[MAX_EPOCHS];
  int veto_value[MAX_EPOCHS];
  bit [31:0] table_value[MAX_EPOCHS];

  // input streams
  int y_in[CHANNELS][MAX_CROSSINGS + 8];
  bit m5_in[CHANNELS][MAX_CROSSINGS + 8];
  int raw_in[CHANNELS][MAX_CROSSINGS + 8];
  int d_in[CHANNELS][MAX_CROSSINGS + 8];
  bit mask_in[CHANNELS][MAX_CROSSINGS + 8];

  // configuration bus schedule and expected read data
  int op_kind[MAX_CYCLES];
  bit [11:0] op_addr[MAX_CYCLES];
  bit [31:0] op_data[MAX_CYCLES];
  bit [3:0] op_strb[MAX_CYCLES];
  bit [31:0] expected_rdata[MAX_CYCLES + 1][UNITS];

  // expected outputs
  bit exp_peak[CHANNELS][MAX_CROSSINGS];
  bit exp_mid[CHANNELS][MAX_CROSSINGS];
  int exp_y[CHANNELS][MAX_CROSSINGS];
  bit exp_sat[CHANNELS][MAX_CROSSINGS + 8];
  bit exp_satpulse[CHANNELS][MAX_CROSSINGS];
  bit exp_id[CHANNELS][MAX_CROSSINGS];
  bit exp_cand[CHANNELS][MAX_CROSSINGS];
  bit exp_clear[CHANNELS][MAX_CROSSINGS];
  int exp_result[CHANNELS][MAX_CROSSINGS];
  int exp_tower[CHANNELS][MAX_CROSSINGS];

  // ---------------------------------------------------------------------------
  // coverage of the corner cases
  int cov_flat_peak;
  int cov_flat_second;
  int cov_sat_first;
  int cov_sat_wrap;
  int cov_sat_outcome[4];
  int cov_sat_start_vetoed;
  int cov_sat_pending_vs_start;
  int cov_adjacent_ids;
  int cov_adjacent_vetoed;
  int cov_veto_edge[16];
  int cov_veto_block[16];
  int cov_index[32];
  int cov_mid_kill;
  int cov_peak_commit;
  int cov_range_commit;
  int cov_code_commit;
  int cov_forced_full;
  int cov_clip_high;
  int cov_clip_negative;
  int cov_noise_cut;
  int cov_first_access;
  int cov_sat_veto_switch;
  int cov_final_veto_switch;
  int total_ids;
  int total_peaks;
  int total_starts;

  int errors;
  int checks;

  // ---------------------------------------------------------------------------
  // register model
  function automatic bit [31:0] field_mask(int word);
    case (word)
      WORD_PEAK: return 32'h0000_FFFF;
      WORD_SAT: return 32'h3FFF_3FFF;
      WORD_RANGE: return 32'hFFFF_FFFF;
      WORD_CAL: return 32'h0FFF_FFFF;
      WORD_CUT: return 32'h0000_03FF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] word_default(int word);
    return (word == WORD_CAL) ? 32'h0100_0000 : 32'h0;
  endfunction

  function automatic int word_unit(int word);
    case (word)
      WORD_PEAK: return UNIT_PEAK;
      WORD_SAT: return UNIT_SAT;
      WORD_RANGE: return UNIT_DECIDE;
      default: return UNIT_CAL;
    endcase
  endfunction

  function automatic bit owned(bit [11:0] address);
    int word = int'(address[3:0]);
    return (int'(address[11:8]) == SLICE) && (address[7:4] != 4'd15) &&
        (word >= WORD_PEAK) && (word <= WORD_CUT);
  endfunction

  function automatic bit [11:0] make_address(int slice, int slot, int word);
    return {slice[3:0], slot[3:0], word[3:0]};
  endfunction

  // an address that none of the four units answers
  function automatic bit [11:0] foreign_address();
    case (urange(
        0, 2
    ))
      0:
      return make_address((SLICE + urange(1, 15)) % 16, urange(0, 15), urange(WORD_PEAK, WORD_CUT));
      1: return make_address(SLICE, 15, urange(0, 15));
      default: begin
        int word = urange(0, 10);
        if (word >= WORD_PEAK) word = word + 5;
        return make_address(SLICE, urange(0, 14), word);
      end
    endcase
  endfunction

  function automatic bit [31:0] random_word(int word);
    bit [31:0] value;
    int low;
    int high;
    case (word)
      WORD_PEAK: begin
        if (chance(25)) value = 0;
        else if (chance(80)) value = urange(0, 300);
        else value = urange(0, 65535);
      end
      WORD_SAT: begin
        low   = chance(20) ? 0 : (chance(90) ? urange(0, 3000) : urange(0, 16383));
        high  = chance(20) ? 0 : (chance(90) ? urange(0, 3000) : urange(0, 16383));
        value = {2'b00, high[13:0], 2'b00, low[13:0]};
      end
      WORD_RANGE: begin
        low = chance(20) ? 0 : (chance(80) ? urange(0, 3000) : urange(0, 65535));
        high = chance(20) ? urange(0, 6000) : (chance(80) ? urange(1000, 30000) : urange(0, 65535));
        value = {high[15:0], low[15:0]};
      end
      WORD_CAL: begin
        low = chance(20) ? 0 : (chance(85) ? urange(0, 300) : urange(0, 65535));
        case (urange(
            0, 5
        ))
          0: high = 0;
          1: high = 4095;
          2: high = 256;
          default: high = urange(0, 4095);
        endcase
        value = {4'h0, high[11:0], low[15:0]};
      end
      default: begin
        if (chance(40)) value = 0;
        else if (chance(70)) value = urange(0, 63);
        else value = urange(0, 1023);
      end
    endcase
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // plan a run
  task automatic plan_run(int run);
    int spacing;
    orbit_length = (run % 3 == 0) ? 32 : ((run % 3 == 1) ? 40 : 47);

    // commits at orbit boundaries, one or two orbits apart
    num_epochs = 1;
    commit_crossing[0] = 0;
    spacing = orbit_length * urange(1, 2);
    while (num_epochs < MAX_EPOCHS) begin
      int next = (num_epochs == 1) ? spacing : commit_crossing[num_epochs-1] + orbit_length * urange(
          1, 2
      );
      if (next + 2 * orbit_length + 8 >= MAX_CROSSINGS) break;
      commit_crossing[num_epochs] = next;
      num_epochs++;
      if (num_epochs > 2 && chance(25)) break;
    end
    crossings = commit_crossing[num_epochs-1] + orbit_length + urange(0, orbit_length);
    stream_length = crossings + 8;
    last_cycle = PHASES * crossings + OFF_RESULT + 1;

    for (int n = 0; n < MAX_CROSSINGS; n++) is_commit[n] = 0;
    for (int e = 1; e < num_epochs; e++) is_commit[commit_crossing[e]] = 1;
    for (int n = 0; n < MAX_CROSSINGS + 8; n++) begin
      epoch_at[n] = 0;
      for (int e = 1; e < num_epochs; e++) if (commit_crossing[e] <= n) epoch_at[n] = e;
    end

    // planned settings
    for (int c = 0; c < CHANNELS; c++)
      for (int w = 0; w < 16; w++) plan_word[0][c][w] = word_default(w);
    plan_code[0]  = int'(`EB_SAT_CODE_DEFAULT);
    plan_veto[0]  = int'(`EB_VETO_DEFAULT);
    plan_table[0] = `EB_TABLE_DEFAULT;
    for (int e = 1; e < num_epochs; e++) begin
      for (int c = 0; c < CHANNELS; c++)
      for (int w = WORD_PEAK; w <= WORD_CUT; w++)
      plan_word[e][c][w] = chance(60) ? random_word(w) : plan_word[e-1][c][w];
      case (urange(
          0, 9
      ))
        0, 1, 2: plan_code[e] = 16383;
        3: plan_code[e] = urange(0, 16383);
        default: plan_code[e] = urange(6000, 16383);
      endcase
      // every veto value turns up within a few runs
      plan_veto[e]  = (run * 5 + e * 7) % 16;
      plan_table[e] = chance(20) ? `EB_TABLE_DEFAULT : rnd();
    end
  endtask

  // ---------------------------------------------------------------------------
  // input streams, aimed at the planned thresholds
  function automatic int near(int value, int spread);
    int result = value + urange(-spread, spread);
    if (result < 0) result = 0;
    return result;
  endfunction

  function automatic int clip16(int value);
    if (value < 0) return 0;
    if (value > 65535) return 65535;
    return value;
  endfunction

  task automatic make_streams(int run);
    for (int c = 0; c < CHANNELS; c++) begin
      int n;
      // background
      for (n = 0; n < MAX_CROSSINGS + 8; n++) begin
        y_in[c][n] = urange(0, 40);
        m5_in[c][n] = chance(3);
        raw_in[c][n] = urange(0, 1500);
        mask_in[c][n] = chance(4);
        d_in[c][n] = urange(-500, 3500);
      end

      // filtered pulses
      n = 0;
      while (n < stream_length) begin
        if (chance(15)) begin
          int e = epoch_at[n];
          int amplitude;
          int shape = urange(0, 5);
          int length;
          int values[6];
          int offset = int'(plan_word[e][c][WORD_CAL][15:0]);
          int slope = int'(plan_word[e][c][WORD_CAL][27:16]);
          case (urange(
              0, 9
          ))
            0: amplitude = near(int'(plan_word[e][c][WORD_PEAK][15:0]), 1);
            1: amplitude = near(int'(plan_word[e][c][WORD_RANGE][15:0]), 1);
            2: amplitude = near(int'(plan_word[e][c][WORD_RANGE][31:16]), 1);
            3: amplitude = urange(0, 65535);
            // ET at full scale and at the noise cut
            4: amplitude = offset + ((slope > 0) ? near(1023 * 256 / slope, 2) : 0);
            5:
            amplitude = offset +
                ((slope > 0) ? near(int'(plan_word[e][c][WORD_CUT][9:0]) * 256 / slope, 2) : 0);
            // product just above a power of two
            6: amplitude = offset + urange(32768, 32848);
            default: amplitude = urange(50, 4000);
          endcase
          case (shape)
            0: begin  // single peak
              values = '{amplitude / 3, amplitude, amplitude / 2, amplitude / 5, 0, 0};
              length = 4;
            end
            1: begin  // flat top of two
              values = '{amplitude / 3, amplitude, amplitude, amplitude / 3, 0, 0};
              length = 4;
            end
            2: begin  // plateau of three
              values = '{amplitude / 2, amplitude, amplitude, amplitude, amplitude / 2, 0};
              length = 5;
            end
            3: begin  // peaks in adjacent crossings of a pair of pulses
              values = '{amplitude / 2, amplitude, amplitude - 1, amplitude + 2, amplitude / 2, 0};
              length = 5;
            end
            4: begin  // two peaks two crossings apart
              values = '{amplitude, amplitude / 2, amplitude, amplitude / 4, 0, 0};
              length = 4;
            end
            default: begin  // rising ramp into a flat top
              values = '{amplitude / 4, amplitude / 2, amplitude, amplitude, amplitude / 3, 0};
              length = 5;
            end
          endcase
          for (int k = 0; k < length && n + k < MAX_CROSSINGS + 8; k++)
          y_in[c][n+k] = clip16(values[k]);
          n = n + length + urange(0, 3);
        end else begin
          n++;
        end
      end

      // masked windows
      for (n = 0; n < stream_length; n++) begin
        if (chance(1)) begin
          int length = urange(2, 6);
          for (int k = 0; k < length && n + k < MAX_CROSSINGS + 8; k++) m5_in[c][n+k] = 1'b1;
        end
      end

      // saturated pulses and the samples before them
      n = 0;
      while (n < stream_length) begin
        int e = epoch_at[n];
        if (chance(7)) begin
          int code = plan_code[e];
          int length = urange(1, 4);
          int low = int'(plan_word[e][c][WORD_SAT][13:0]);
          int high = int'(plan_word[e][c][WORD_SAT][29:16]);
          if (n >= 2) begin
            d_in[c][n-1] = chance(50) ? near(high, 1) : urange(-200, 4000);
            d_in[c][n-2] = chance(50) ? near(low, 1) : urange(-200, 4000);
          end
          for (int k = 0; k < length && n + k < MAX_CROSSINGS + 8; k++) begin
            raw_in[c][n+k] = chance(20) ? code : urange(code, 16383);
            if (chance(5)) mask_in[c][n+k] = 1'b1;
          end
          n = n + length + urange(0, 8);
        end else begin
          if (chance(3)) raw_in[c][n] = (plan_code[e] > 0) ? plan_code[e] - 1 : 0;
          n++;
        end
      end

      // saturation in the first crossings after reset
      if (run % 3 == 0 && chance(50)) begin
        raw_in[c][0]  = 16383;
        mask_in[c][0] = 1'b0;
        if (chance(50)) begin
          raw_in[c][1]  = 16383;
          mask_in[c][1] = 1'b0;
        end
      end
    end

    // With a veto of 0 or 1 two starts two crossings apart can give sat[n] and
    // sat[n+1] together. Place that pattern with a peak at n.
    for (int e = 1; e < num_epochs; e++) begin
      int c = e % (CHANNELS - 1);
      int m = commit_crossing[e] + 20;
      if (plan_veto[e] > 1) continue;
      for (int n = m - 17; n <= m + 3; n++) begin
        raw_in[c][n]  = 0;
        mask_in[c][n] = 1'b0;
        m5_in[c][n]   = 1'b0;
      end
      raw_in[c][m] = 16383;
      raw_in[c][m+2] = 16383;
      d_in[c][m-2] = -100;
      d_in[c][m-1] = -100;
      d_in[c][m] = 16383;
      d_in[c][m+1] = 16383;
      y_in[c][m] = 1000;
      y_in[c][m+1] = 60000;
      y_in[c][m+2] = 1000;
    end

    // Channel 14 of crossing B-1 is the last one that must load the old veto
    // value. Where a commit changes the veto, place a start or a peak there and
    // the next one where the old and the new window disagree.
    for (int e = 1; e < num_epochs; e++) begin
      int old_last = commit_crossing[e] - 1;
      int old_veto = plan_veto[e-1];
      int new_veto = plan_veto[e];
      int second;
      if (old_veto == new_veto) continue;
      second = old_last + urange((old_veto < new_veto ? old_veto : new_veto) + 1,
                                 old_veto > new_veto ? old_veto : new_veto);
      for (int n = old_last - 17; n <= second + 2; n++) begin
        raw_in[CHANNELS-1][n]  = 0;
        mask_in[CHANNELS-1][n] = 1'b0;
        m5_in[CHANNELS-1][n]   = 1'b0;
        y_in[CHANNELS-1][n]    = 0;
      end
      if (e % 2 == 1) begin
        raw_in[CHANNELS-1][old_last] = 16383;
        raw_in[CHANNELS-1][second]   = 16383;
      end else begin
        y_in[CHANNELS-1][old_last] = 5000;
        y_in[CHANNELS-1][second]   = 5000;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // configuration bus schedule
  task automatic place(ref int cycle, input int kind, input bit [11:0] address,
                       input bit [31:0] data, input bit [3:0] strobe, input int limit);
    if (chance(30)) cycle = cycle + urange(1, 3);
    if (cycle >= limit) return;
    op_kind[cycle] = kind;
    op_addr[cycle] = address;
    op_data[cycle] = data;
    op_strb[cycle] = strobe;
    cycle++;
  endtask

  function automatic bit [11:0] read_address();
    if (chance(70)) return make_address(SLICE, urange(0, 14), urange(WORD_PEAK, WORD_CUT));
    return foreign_address();
  endfunction

  task automatic plan_bus();
    bit [31:0] shadow[CHANNELS][16];
    int cycle;

    for (int t = 0; t < MAX_CYCLES; t++) op_kind[t] = OP_NONE;

    // an access in the first cycle after reset
    op_kind[0] = chance(50) ? OP_READ : OP_WRITE;
    op_addr[0] = make_address(SLICE, urange(0, 14), urange(WORD_PEAK, WORD_CUT));
    op_data[0] = rnd();
    op_strb[0] = 4'hF;

    // writes of each epoch between the previous hold-off and the commit
    for (int e = 1; e <= num_epochs; e++) begin
      int start = (e == 1) ? 1 : PHASES * commit_crossing[e-1] + HOLDOFF + 1;
      int limit = (e < num_epochs) ? PHASES * commit_crossing[e] : last_cycle - 20;
      cycle = start;
      if (e < num_epochs) global_cycle[e] = urange(start, limit - 1);
      for (int c = 0; c < CHANNELS; c++) begin
        for (int w = WORD_PEAK; w <= WORD_CUT; w++) begin
          bit [31:0] target;
          if (e < num_epochs) begin
            if (plan_word[e][c][w] == plan_word[e-1][c][w] && chance(80)) continue;
            target = plan_word[e][c][w];
          end else begin
            // written after the last commit, so never active
            if (!chance(5)) continue;
            target = random_word(w);
          end
          if (chance(20)) place(cycle, OP_WRITE, make_address(SLICE, c, w), rnd(), 4'hF, limit);
          if (chance(10)) place(cycle, OP_WRITE, foreign_address(), rnd(), 4'(rnd()), limit);
          if (chance(10)) place(cycle, OP_READ, read_address(), 0, 0, limit);
          // one to three writes with random strobes, so that some bytes
          // may keep their old value
          repeat (urange(
              1, 3
          )) begin
            bit [ 3:0] strobe = 4'(rnd());
            bit [31:0] lanes = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
            place(cycle, OP_WRITE, make_address(SLICE, c, w), (target & lanes) | (rnd() & ~lanes),
                  strobe, limit);
            if (chance(40)) place(cycle, OP_READ, make_address(SLICE, c, w), 0, 0, limit);
          end
        end
      end
      // reads of every word before the commit
      for (int k = 0; k < 20; k++) place(cycle, OP_READ, read_address(), 0, 0, limit);
    end

    // reads are never held off, so some fall inside the hold-off
    for (int t = 1; t < last_cycle - 2; t++) begin
      if (op_kind[t] == OP_NONE && op_kind[t-1] == OP_NONE && chance(2)) begin
        op_kind[t] = OP_READ;
        op_addr[t] = read_address();
      end
    end

    // register model in time order
    for (int c = 0; c < CHANNELS; c++) for (int w = 0; w < 16; w++) shadow[c][w] = word_default(w);
    for (int t = 0; t <= MAX_CYCLES; t++) for (int u = 0; u < UNITS; u++) expected_rdata[t][u] = 0;
    // the global shadows of epoch e are set before its commit and held
    for (int e = 0; e < num_epochs; e++) begin
      code_value[e]  = plan_code[e];
      veto_value[e]  = plan_veto[e];
      table_value[e] = plan_table[e];
    end
    for (int c = 0; c < CHANNELS; c++) snapshot(0, c, shadow[c]);

    for (int t = 0; t < last_cycle; t++) begin
      for (int e = 1; e < num_epochs; e++) begin
        if (t == PHASES * commit_crossing[e]) begin
          for (int c = 0; c < CHANNELS; c++) snapshot(e, c, shadow[c]);
        end
      end
      if (op_kind[t] != OP_NONE && owned(op_addr[t])) begin
        int c = int'(op_addr[t][7:4]);
        int w = int'(op_addr[t][3:0]);
        if (op_kind[t] == OP_WRITE) begin
          bit [31:0] enable = {{8{op_strb[t][3]}}, {8{op_strb[t][2]}}, {8{op_strb[t][1]}}, {8{op_strb[t][0]}}} &
              field_mask(
              w
          );
          shadow[c][w] = (shadow[c][w] & ~enable) | (op_data[t] & enable);
        end else begin
          expected_rdata[t+1][word_unit(w)] = shadow[c][w];
          if (t == 0) cov_first_access++;
        end
      end
    end
  endtask

  function automatic void snapshot(int e, int c, bit [31:0] word[16]);
    peak_threshold[e][c] = int'(word[WORD_PEAK][15:0]);
    sat_low[e][c] = int'(word[WORD_SAT][13:0]);
    sat_high[e][c] = int'(word[WORD_SAT][29:16]);
    range_mid[e][c] = int'(word[WORD_RANGE][15:0]);
    range_high[e][c] = int'(word[WORD_RANGE][31:16]);
    cal_offset[e][c] = int'(word[WORD_CAL][15:0]);
    cal_slope[e][c] = int'(word[WORD_CAL][27:16]);
    noise_cut[e][c] = int'(word[WORD_CUT][9:0]);
  endfunction

  // ---------------------------------------------------------------------------
  // reference model of the identification path
  task automatic compute_expected();
    bit sample[MAX_CROSSINGS + 8];
    for (int c = 0; c < CHANNELS; c++) begin
      int count;
      int final_count;
      int last_veto;
      int last_id;
      int switch_id = -1;

      // saturated samples, each with the code in force when it is evaluated
      for (int n = 0; n < stream_length; n++) begin
        sample[n] = (raw_in[c][n] >= code_value[epoch_at[n]]) && !mask_in[c][n];
        exp_sat[c][n] = 1'b0;
        if (n > 0 && is_commit[n] && code_value[epoch_at[n]] != code_value[epoch_at[n-1]] &&
            ((raw_in[c][n] >= code_value[epoch_at[n]]) != (raw_in[c][n] >= code_value[epoch_at[n-1]])))
          cov_code_commit++;
      end
      exp_sat[c][stream_length] = 1'b0;

      // saturation starts and veto
      count = 0;
      for (int m = 0; m < stream_length; m++) begin
        int e = epoch_at[m];
        bit previous = (m > 0) ? sample[m-1] : 1'b0;
        if (sample[m] && !previous && count == 0) begin
          int d_1 = (m >= 1) ? d_in[c][m-1] : 0;
          int d_2 = (m >= 2) ? d_in[c][m-2] : 0;
          bit above_high = d_1 > sat_high[e][c];
          bit above_low = d_2 > sat_low[e][c];
          cov_sat_outcome[{above_high, above_low}]++;
          total_starts++;
          if (m == 0) cov_sat_first++;
          if (m > 0 && m % orbit_length == 0) cov_sat_wrap++;
          if (m > 0 && exp_sat[c][m]) cov_sat_pending_vs_start++;
          if (above_high && above_low) exp_sat[c][m] = 1'b1;
          else exp_sat[c][m+1] = 1'b1;
          count = veto_value[e];
          if (c == CHANNELS - 1 && is_commit[m+1] && veto_value[e] != veto_value[e+1]) begin
            for (int k = 1; k <= 15 && m + k < stream_length; k++) begin
              if (sample[m+k] && !sample[m+k-1]) begin
                if ((k > veto_value[e]) != (k > veto_value[e+1])) cov_sat_veto_switch++;
                break;
              end
            end
          end
        end else begin
          if (sample[m] && !previous) cov_sat_start_vetoed++;
          if (count > 0) count--;
        end
      end

      for (int n = 0; n < crossings; n++) begin
        int e = epoch_at[n];
        int y_before = (n > 0) ? y_in[c][n-1] : 0;
        int y_now = y_in[c][n];
        int y_after = y_in[c][n+1];
        int threshold = peak_threshold[epoch_at[n+1]][c];
        bit pulse = 1'b0;
        bit peak_now;
        bit mid_now;
        int range;
        int index;
        bit candidate;
        bit id;
        int energy;
        int field;

        // peak finder, threshold in force at crossing n+1
        peak_now = (y_now > y_before) && (y_now >= y_after) && (y_now >= threshold);
        mid_now  = ((n > 0) ? m5_in[c][n-1] : 1'b0) || m5_in[c][n] || m5_in[c][n+1];
        if (peak_now) total_peaks++;
        if (peak_now && y_now == y_after) cov_flat_peak++;
        if (n > 0 && y_now == y_before && exp_peak[c][n-1]) cov_flat_second++;
        if (epoch_at[n+1] != e && threshold != peak_threshold[e][c] &&
            (peak_now != ((y_now > y_before) && (y_now >= y_after) && (y_now >= peak_threshold[e][c]))))
          cov_peak_commit++;
        exp_peak[c][n] = peak_now;
        exp_mid[c][n]  = mid_now;
        exp_y[c][n]    = y_now;

        for (int k = n - 2; k <= n + 2; k++) if (k >= 0 && sample[k]) pulse = 1'b1;
        exp_satpulse[c][n] = pulse;

        // decision
        if (pulse) range = 3;
        else if (y_now >= range_high[e][c]) range = 2;
        else if (y_now >= range_mid[e][c]) range = 1;
        else range = 0;
        if (n > 0 && is_commit[n] && !pulse) begin
          int old_range = (y_now >= range_high[e-1][c]) ? 2 : ((y_now >= range_mid[e-1][c]) ? 1 : 0);
          if (old_range != range) cov_range_commit++;
        end
        index = range * 8 + (peak_now ? 4 : 0) + (exp_sat[c][n] ? 2 : 0) + (exp_sat[c][n+1] ? 1 : 0);
        cov_index[index]++;
        candidate = table_value[e][index] && !mid_now;
        if (table_value[e][index] && mid_now) cov_mid_kill++;
        if (n == 0) begin
          final_count = 0;
          last_veto = 0;
          last_id = -100;
        end
        id = candidate && final_count == 0;
        exp_cand[c][n] = candidate;
        exp_clear[c][n] = final_count == 0;
        if (candidate && final_count != 0) begin
          cov_veto_block[last_veto]++;
          if (last_id == n - 1) cov_adjacent_vetoed++;
        end
        if (id && last_id >= 0 && n - last_id == last_veto + 1) cov_veto_edge[last_veto]++;
        if (id && last_id == n - 1) cov_adjacent_ids++;
        if (id && c == CHANNELS - 1 && is_commit[n+1] && veto_value[e] != veto_value[e+1])
          switch_id = n;
        if (candidate && switch_id >= 0 && n > switch_id) begin
          if ((n - switch_id > veto_value[e-1]) != (n - switch_id > veto_value[e]))
            cov_final_veto_switch++;
          switch_id = -1;
        end
        if (id) begin
          final_count = veto_value[e];
          last_veto = veto_value[e];
          last_id = n;
          total_ids++;
        end else if (final_count > 0) begin
          final_count--;
        end
        exp_id[c][n] = id;

        // calibration
        energy = ((y_now - cal_offset[e][c]) * cal_slope[e][c]) >>> 8;
        if (energy < 0) begin
          energy = 0;
          cov_clip_negative++;
        end
        if (energy > 1023) begin
          energy = 1023;
          cov_clip_high++;
        end
        if (energy < noise_cut[e][c]) begin
          if (energy > 0) cov_noise_cut++;
          energy = 0;
        end
        if (mid_now) field = 0;
        else if (id && pulse) begin
          field = 1023;
          cov_forced_full++;
        end else field = energy;
        exp_result[c][n] = field | (int'(id) << 10) | (int'(peak_now) << 11) | (int'(exp_sat[c][n]) << 12) |
            (int'(pulse) << 13) | (int'(mid_now) << 14);
        exp_tower[c][n] = id ? field : 0;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // drive and check one cycle
  function automatic bit [`EB_TAG_W-1:0] make_tag(int cycle);
    bit [`EB_TAG_W-1:0] tag = '0;
    int crossing = cycle / PHASES;
    tag[`EB_TAG_PHASE] = 4'(cycle % PHASES);
    tag[`EB_TAG_CROSSING] = 12'(crossing % orbit_length);
    tag[`EB_TAG_INDEX] = 12'(crossing % 4096);
    tag[`EB_TAG_EMPTY] = crossing[2];
    tag[`EB_TAG_ORBIT_START] = (crossing % orbit_length) == 0;
    tag[`EB_TAG_COMMIT] = (crossing < MAX_CROSSINGS) ? is_commit[crossing] : 1'b0;
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    return tag;
  endfunction

  function automatic bit [`EB_TAG_W-1:0] tap(int cycle, int offset);
    return (cycle >= offset) ? make_tag(cycle - offset) : '0;
  endfunction

  task automatic drive(int cycle);
    int crossing;
    int c;

    tag_24 = tap(cycle, OFF_SAT_IN);
    tag_60 = tap(cycle, OFF_FIR);
    tag_76 = tap(cycle, OFF_ID);
    tag_78 = tap(cycle, OFF_DECIDE);

    // saturation inputs, junk outside the streams
    crossing = (cycle - OFF_SAT_IN) / PHASES;
    c = (cycle - OFF_SAT_IN) % PHASES;
    if (cycle >= OFF_SAT_IN && crossing < stream_length) begin
      ped_raw = 14'(raw_in[c][crossing]);
      ped_d = 15'(d_in[c][crossing]);
      ped_mask = mask_in[c][crossing];
    end else begin
      // junk that would saturate, so that a history written from it shows
      ped_raw = chance(50) ? 14'h3FFF : 14'(rnd());
      ped_d = 15'(rnd());
      ped_mask = 1'(rnd());
    end

    // filter outputs
    crossing = (cycle - OFF_FIR) / PHASES;
    c = (cycle - OFF_FIR) % PHASES;
    if (cycle >= OFF_FIR && crossing < stream_length) begin
      fir_y  = 16'(y_in[c][crossing]);
      fir_m5 = m5_in[c][crossing];
    end else begin
      fir_y  = 16'(rnd());
      fir_m5 = 1'(rnd());
    end

    // global shadows
    sat_code = `EB_SAT_CODE_DEFAULT;
    veto = `EB_VETO_DEFAULT;
    decision_table = `EB_TABLE_DEFAULT;
    for (int e = 1; e < num_epochs; e++) begin
      if (cycle >= global_cycle[e]) begin
        sat_code = 14'(plan_code[e]);
        veto = 4'(plan_veto[e]);
        decision_table = plan_table[e];
      end
    end

    // configuration bus
    cfg_write = (op_kind[cycle] == OP_WRITE);
    cfg_read  = (op_kind[cycle] == OP_READ);
    cfg_addr  = op_addr[cycle];
    cfg_wdata = op_data[cycle];
    cfg_wstrb = op_strb[cycle];
  endtask

  task automatic drive_reset();
    tag_24 = '0;
    tag_60 = '0;
    tag_76 = '0;
    tag_78 = '0;
    ped_raw = 14'(rnd());
    ped_d = 15'(rnd());
    ped_mask = 1'(rnd());
    fir_y = 16'(rnd());
    fir_m5 = 1'(rnd());
    sat_code = 14'(rnd());
    veto = 4'(rnd());
    decision_table = rnd();
    // accesses while in reset must leave no trace
    cfg_write = chance(50);
    cfg_read = !cfg_write && chance(50);
    cfg_addr = make_address(SLICE, urange(0, 14), urange(WORD_PEAK, WORD_CUT));
    cfg_wdata = rnd();
    cfg_wstrb = 4'(rnd());
  endtask

  task automatic fail(string what);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR %s", what);
  endtask

  task automatic check(int run, int cycle);
    int crossing;
    int c;

    // peak and saturation flags at offset 76
    if (cycle >= OFF_ID) begin
      crossing = (cycle - OFF_ID) / PHASES;
      c = (cycle - OFF_ID) % PHASES;
      if (crossing < crossings) begin
        checks++;
        if (peak !== exp_peak[c][crossing] || peak_mid !== exp_mid[c][crossing] ||
            peak_y !== 16'(exp_y[c][crossing]))
          fail($sformatf(
               "run %0d crossing %0d channel %0d: peak %b mid %b y %0d, expected %b %b %0d",
               run,
               crossing,
               c,
               peak,
               peak_mid,
               peak_y,
               exp_peak[c][crossing],
               exp_mid[c][crossing],
               exp_y[c][crossing]
               ));
        if (sat_now !== exp_sat[c][crossing] || sat_next !== exp_sat[c][crossing+1] ||
            sat_pulse !== exp_satpulse[c][crossing])
          fail($sformatf(
               "run %0d crossing %0d channel %0d: sat %b next %b pulse %b, expected %b %b %b",
               run,
               crossing,
               c,
               sat_now,
               sat_next,
               sat_pulse,
               exp_sat[c][crossing],
               exp_sat[c][crossing+1],
               exp_satpulse[c][crossing]
               ));
      end
    end

    // pair link at offset 77
    if (cycle >= OFF_DECIDE - 1) begin
      crossing = (cycle - OFF_DECIDE + 1) / PHASES;
      c = (cycle - OFF_DECIDE + 1) % PHASES;
      if (crossing < crossings) begin
        checks++;
        if (link_cand !== exp_cand[c][crossing] || link_veto_clear !== exp_clear[c][crossing])
          fail($sformatf(
               "run %0d crossing %0d channel %0d: link cand %b veto clear %b, expected %b %b",
               run,
               crossing,
               c,
               link_cand,
               link_veto_clear,
               exp_cand[c][crossing],
               exp_clear[c][crossing]
               ));
      end
    end

    // decision at offset 78
    if (cycle >= OFF_DECIDE) begin
      crossing = (cycle - OFF_DECIDE) / PHASES;
      c = (cycle - OFF_DECIDE) % PHASES;
      if (crossing < crossings) begin
        checks++;
        if (dec_id !== exp_id[c][crossing] || dec_peak !== exp_peak[c][crossing] ||
            dec_sat !== exp_sat[c][crossing] || dec_satpulse !== exp_satpulse[c][crossing] ||
            dec_mid !== exp_mid[c][crossing])
          fail($sformatf(
               "run %0d crossing %0d channel %0d: decision %b%b%b%b%b, expected %b%b%b%b%b",
               run,
               crossing,
               c,
               dec_id,
               dec_peak,
               dec_sat,
               dec_satpulse,
               dec_mid,
               exp_id[c][crossing],
               exp_peak[c][crossing],
               exp_sat[c][crossing],
               exp_satpulse[c][crossing],
               exp_mid[c][crossing]
               ));
      end
    end else if (dec_id !== 1'b0) begin
      fail($sformatf("run %0d cycle %0d: id on a crossing from before reset", run, cycle));
    end

    // result word at offset 79
    if (cycle >= OFF_RESULT) begin
      crossing = (cycle - OFF_RESULT) / PHASES;
      c = (cycle - OFF_RESULT) % PHASES;
      if (crossing < crossings) begin
        checks++;
        if (result_word !== 16'(exp_result[c][crossing]) || tower_et !== 10'(exp_tower[c][crossing]))
          fail($sformatf(
               "run %0d crossing %0d channel %0d: result %h tower %0d, expected %h %0d",
               run,
               crossing,
               c,
               result_word,
               tower_et,
               16'(exp_result[c][crossing]),
               exp_tower[c][crossing]
               ));
      end
    end else if (tower_et !== 10'd0 || result_word !== 16'd0) begin
      fail($sformatf("run %0d cycle %0d: result on a crossing from before reset", run, cycle));
    end

    // read data one cycle after the read
    for (int u = 0; u < UNITS; u++) begin
      if (rdata[u] !== expected_rdata[cycle][u])
        fail($sformatf(
             "run %0d cycle %0d: unit %0d read data %h, expected %h",
             run,
             cycle,
             u,
             rdata[u],
             expected_rdata[cycle][u]
             ));
    end
  endtask

  // ---------------------------------------------------------------------------
  task automatic report_coverage();
    int missing = 0;
    $display("coverage: peaks %0d, saturation starts %0d, ids %0d, output checks %0d", total_peaks,
             total_starts, total_ids, checks);
    $display("  flat top peak on first %0d, second of flat top %0d", cov_flat_peak,
             cov_flat_second);
    $display("  saturation in crossing 0 %0d, at the orbit wrap %0d, start vetoed %0d",
             cov_sat_first, cov_sat_wrap, cov_sat_start_vetoed);
    $display("  saturation outcomes (high,low) 00 %0d 01 %0d 10 %0d 11 %0d", cov_sat_outcome[0],
             cov_sat_outcome[1], cov_sat_outcome[2], cov_sat_outcome[3]);
    $display("  ids in adjacent crossings %0d, adjacent candidate vetoed %0d", cov_adjacent_ids,
             cov_adjacent_vetoed);
    $display(
        "  candidate killed by mid %0d, ET forced full %0d, clip high %0d, clip negative %0d, noise cut %0d",
        cov_mid_kill, cov_forced_full, cov_clip_high, cov_clip_negative, cov_noise_cut);
    $display(
        "  commit decides: peak[B-1] %0d, range at B %0d, code at B %0d, access in first cycle %0d",
        cov_peak_commit, cov_range_commit, cov_code_commit, cov_first_access);
    $display("  veto change after an id at B-1 decides: saturation %0d, final %0d",
             cov_sat_veto_switch, cov_final_veto_switch);
    for (int v = 0; v < 16; v++)
      $display(
          "  veto %2d: id at window end %0d, candidate blocked %0d",
          v,
          cov_veto_edge[v],
          cov_veto_block[v]
      );

    if (cov_flat_peak == 0 || cov_flat_second == 0) missing++;
    if (cov_sat_first == 0 || cov_sat_wrap == 0 || cov_sat_start_vetoed == 0) missing++;
    for (int k = 0; k < 4; k++) if (cov_sat_outcome[k] == 0) missing++;
    if (cov_adjacent_ids == 0 || cov_adjacent_vetoed == 0) missing++;
    if (cov_mid_kill == 0 || cov_forced_full == 0 || cov_clip_high == 0 || cov_clip_negative == 0)
      missing++;
    if (cov_noise_cut == 0) missing++;
    if (cov_peak_commit == 0 || cov_range_commit == 0 || cov_code_commit == 0) missing++;
    if (cov_first_access == 0) missing++;
    if (cov_sat_veto_switch == 0 || cov_final_veto_switch == 0) missing++;
    for (int v = 0; v < 16; v++) begin
      if (cov_veto_edge[v] == 0) missing++;
      if (v > 0 && cov_veto_block[v] == 0) missing++;
    end
    // sat[n] or sat[n+1] implies satpulse[n], so outside the SAT range only
    // the indices with both saturation bits clear can occur
    for (int k = 0; k < 32; k++) begin
      if ((k < 24 && (k % 4) != 0)) continue;
      if (cov_index[k] == 0) begin
        $display("  table index %0d never used", k);
        missing++;
      end
    end
    if (missing > 0) fail($sformatf("%0d coverage points not reached", missing));
  endtask

  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int runs;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("runs=%d", runs)) runs = 40;
    rng_state = 32'h9E37_79B9 ^ seed;
    errors = 0;
    checks = 0;

    for (int run = 0; run < runs; run++) begin
      int stop;
      plan_run(run);
      make_streams(run);
      plan_bus();
      compute_expected();

      // reset, sometimes in the middle of the previous run
      repeat (urange(
          1, 4
      )) begin
        @(negedge clk);
        rst_n = 1'b0;
        drive_reset();
      end

      stop = chance(25) ? urange(200, last_cycle - 1) : last_cycle + urange(0, 20);
      for (int cycle = 0; cycle < stop; cycle++) begin
        @(negedge clk);
        rst_n = 1'b1;
        if (cycle < last_cycle) check(run, cycle);
        drive(cycle);
      end
    end

    @(negedge clk);
    report_coverage();
    if (errors > 0) $fatal(1, "FAIL satdecide: %0d errors", errors);
    $display("PASS satdecide");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
