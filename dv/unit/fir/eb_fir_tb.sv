// Unit test of eb_fir against a filter model and the lfilter vectors
`include "eb_defs.vh"

// Helper functions take int channel numbers and whole register words.
/* verilator lint_off UNUSEDSIGNAL */

module eb_fir_tb;

  localparam int SLICE = 2;
  localparam int CHANNELS = 15;
  localparam int TAPS = 5;
  localparam int LATENCY = 6;
  localparam int Y_MAX = 65535;
  localparam int S_MIN = -4096;
  localparam int S_MAX = 4095;
  localparam int RANDOM_CROSSINGS = 3000;
  localparam int RESETS = 3;
  localparam int SETS = 4;

  // tag_23 leads tag_24 by a cycle, and tag_53 trails tag_23 by 30 cycles
  localparam int LEAD = 1;
  localparam int CHAIN = 30;

  // coefficient words and their defined bits
  localparam logic [3:0] WORD_COEF01 = 4'd5;
  localparam logic [3:0] WORD_COEF23 = 4'd6;
  localparam logic [3:0] WORD_COEF4 = 4'd7;
  localparam logic [31:0] MASK_COEF01 = 32'h03FF_03FF;
  localparam logic [31:0] MASK_COEF23 = 32'h03FF_03FF;
  localparam logic [31:0] MASK_COEF4 = 32'h000F_03FF;
  localparam logic [31:0] MASK_SET_COEF4 = 32'h0000_03FF;

  logic                      clk;
  logic                      rst_n;
  logic [     `EB_TAG_W-1:0] tag_23;
  logic [     `EB_TAG_W-1:0] tag_24;
  logic [     `EB_TAG_W-1:0] tag_53;
  logic [       `EB_D_W-1:0] ped_d;
  logic                      ped_mask;
  logic                      ped_played;
  logic [    `EB_CORR_W-1:0] corr;
  logic                      corr_applied;
  logic                      cfg_write;
  logic                      cfg_read;
  logic                      cfg_set_write;
  logic                      cfg_set_read;
  logic [`EB_CFG_ADDR_W-1:0] cfg_addr;
  logic [              31:0] cfg_wdata;
  logic [               3:0] cfg_wstrb;
  logic [              31:0] cfg_rdata;
  logic [       `EB_Y_W-1:0] fir_y;
  logic                      fir_m5;
  logic [    `EB_CORR_W-1:0] fir_s;
  logic                      fir_t5;
  logic [     `EB_SET_W-1:0] fir_set;
  logic                      fir_corrected;
  logic                      setup_changed;
  logic [   `EB_PHASE_W-1:0] setup_channel;

  eb_fir #(
      .SLICE(SLICE)
  ) u_fir (
      .clk          (clk),
      .rst_n        (rst_n),
      .tag_23       (tag_23),
      .tag_24       (tag_24),
      .tag_53       (tag_53),
      .ped_d        (ped_d),
      .ped_mask     (ped_mask),
      .ped_played   (ped_played),
      .corr         (corr),
      .corr_applied (corr_applied),
      .cfg_write    (cfg_write),
      .cfg_read     (cfg_read),
      .cfg_set_write(cfg_set_write),
      .cfg_set_read (cfg_set_read),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_wstrb    (cfg_wstrb),
      .cfg_rdata    (cfg_rdata),
      .fir_y        (fir_y),
      .fir_m5       (fir_m5),
      .fir_s        (fir_s),
      .fir_t5       (fir_t5),
      .fir_set      (fir_set),
      .fir_corrected(fir_corrected),
      .setup_changed(setup_changed),
      .setup_channel(setup_channel)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // model state: register images of every set, active copies, samples and
  // the set of every crossing since reset
  logic [31:0] shadow_image[CHANNELS][SETS][3];
  logic [31:0] active_image[CHANNELS][SETS][3];
  int d_store[CHANNELS][$];
  int set_store[CHANNELS][$];
  bit mask_store[CHANNELS][$];
  bit taint_store[CHANNELS][$];
  bit mask_source_store[CHANNELS][$];
  bit pulse_source_store[CHANNELS][$];
  bit played_source_store[CHANNELS][$];

  // tag chain and the sample staged for the next cycle
  logic [`EB_TAG_W-1:0] tag_history[CHAIN];
  int staged_d;
  bit staged_mask;
  bit staged_played;

  // expectations by cycle
  int cycle;
  int expect_y[int];
  bit expect_m5[int];
  int expect_s[int];
  bit expect_t5[int];
  string expect_what[int];
  int corr_at[int];
  bit applied_at[int];
  int expect_set[int];
  bit expect_corrected[int];
  int set_checked[SETS];
  int corrected_checked;
  int setup_at[int];
  bit read_pending;
  logic [31:0] read_expect;
  int errors;
  int checked;

  // coverage of the stimulus
  int drop_seen[16];
  int min_coef_used;
  int max_coef_used;
  int saturated;
  int clipped_negative;
  int masked_outputs;
  int mid_pulse_commits;
  int partial_writes;
  int reads_checked;
  int vector_checked;
  int corr_vector_checked;

  // coverage of the correction, taints and setup reports
  int corr_large_drop15;
  int corr_clip_high;
  int corr_clip_low;
  int s_clamp_high;
  int s_clamp_low;
  int taint_from_mask;
  int taint_from_pulse;
  int taint_from_played;
  int commits_changed;
  int commits_unchanged;
  int setup_pulses_checked;

  // coverage of the coefficient sets
  int set_outputs[SETS];
  int set_writes;
  int set_partial_writes;
  int set_reads_checked;
  int set_accesses_unaddressed;
  int commits_set_only;
  int mixed_set_outputs;
  int last_commit[CHANNELS];
  bit [SETS-1:0] last_commit_sets[CHANNELS];

  // pulse generator state per channel
  int pulse_left[CHANNELS];
  int pulse_amplitude[CHANNELS];
  int pulse_shape[TAPS] = '{30, 80, 100, 60, 20};

  // the drop sits in COEF4 of set 0 only
  function automatic logic [31:0] word_mask(int set, int slot);
    case (slot)
      0: return MASK_COEF01;
      1: return MASK_COEF23;
      default: return (set == 0) ? MASK_COEF4 : MASK_SET_COEF4;
    endcase
  endfunction

  function automatic void model_reset();
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < SETS; k++) begin
        shadow_image[c][k][0] = 32'd0;
        shadow_image[c][k][1] = 32'd1;  // a2 = 1
        shadow_image[c][k][2] = 32'd0;
      end
      active_image[c] = shadow_image[c];
      last_commit[c] = -10;
      last_commit_sets[c] = '0;
      d_store[c].delete();
      set_store[c].delete();
      mask_store[c].delete();
      taint_store[c].delete();
      mask_source_store[c].delete();
      pulse_source_store[c].delete();
      played_source_store[c].delete();
      pulse_left[c] = 0;
    end
    expect_y.delete();
    expect_m5.delete();
    expect_s.delete();
    expect_t5.delete();
    expect_what.delete();
    corr_at.delete();
    setup_at.delete();
    read_pending = 1'b0;
  endfunction

  function automatic int coefficient(int c, int set, int tap);
    logic [31:0] word;
    logic signed [9:0] field;
    word  = active_image[c][set][tap/2];
    field = (tap % 2 == 0) ? word[9:0] : word[25:16];
    return int'(field);
  endfunction

  function automatic int active_drop(int c);
    return int'(active_image[c][0][2][19:16]);
  endfunction

  // y[x-2] from d[x-4..x] with the coefficients in force for crossing x, of
  // the set of crossing x-2 (set 0 before the first crossing after reset):
  // y = clip(s - corr), s the sum after the drop shift, fir_s = s clamped
  function automatic void model_output(int c, int x, int correction, output int y, output bit m5,
                                       output int s_out, output bit t5);
    longint sum;
    longint shifted;
    longint corrected;
    int drop;
    bit from_mask;
    bit from_pulse;
    bit from_played;
    int set;
    bit data_seen;
    set = (x >= 2) ? set_store[c][x-2] : 0;
    data_seen = 1'b0;
    sum = 0;
    m5 = 1'b0;
    t5 = 1'b0;
    from_mask = 1'b0;
    from_pulse = 1'b0;
    from_played = 1'b0;
    for (int tap = 0; tap < TAPS; tap++) begin
      int source;
      int a;
      source = x - tap;
      if (source < 0) continue;
      a = coefficient(c, set, tap);
      sum += longint'(a) * longint'(d_store[c][source]);
      if (d_store[c][source] != 0) data_seen = 1'b1;
      m5 |= mask_store[c][source];
      t5 |= taint_store[c][source];
      from_mask |= mask_source_store[c][source];
      from_pulse |= pulse_source_store[c][source];
      from_played |= played_source_store[c][source];
      if (d_store[c][source] != 0 && a == -512) min_coef_used++;
      if (d_store[c][source] != 0 && a == 511) max_coef_used++;
    end
    if (data_seen) begin
      set_outputs[set]++;
      if ((x - last_commit[c] == 0 || x - last_commit[c] == 1) && set != 0 &&
          last_commit_sets[c][set])
        mixed_set_outputs++;
    end
    drop = active_drop(c);
    shifted = sum >>> drop;
    corrected = shifted - longint'(correction);
    if (corrected < 0) begin
      y = 0;
      if (sum < 0) clipped_negative++;
      if (shifted >= 0) corr_clip_low++;
    end else if (corrected > longint'(Y_MAX)) begin
      y = Y_MAX;
      saturated++;
      if (shifted <= longint'(Y_MAX)) corr_clip_high++;
    end else begin
      y = int'(corrected);
      if (shifted > 0 && sum != shifted) drop_seen[drop]++;
      if (shifted > 0 && drop == 0) drop_seen[0]++;
    end
    if (shifted > longint'(S_MAX)) begin
      s_out = S_MAX;
      s_clamp_high++;
    end else if (shifted < longint'(S_MIN)) begin
      s_out = S_MIN;
      s_clamp_low++;
    end else s_out = int'(shifted);
    if (drop == 15 && (correction >= 2048 || correction <= -2048) && sum != 0) corr_large_drop15++;
    if (m5) masked_outputs++;
    if (t5 && from_mask && !from_pulse && !from_played) taint_from_mask++;
    if (t5 && !from_mask && from_pulse && !from_played) taint_from_pulse++;
    if (t5 && !from_mask && !from_pulse && from_played) taint_from_played++;
  endfunction

  function automatic logic [`EB_TAG_W-1:0] make_tag(int phase, int crossing, bit commit, int set);
    logic [`EB_TAG_W-1:0] tag;
    tag = '0;
    tag[`EB_TAG_PHASE] = phase[3:0];
    tag[`EB_TAG_CROSSING] = crossing[11:0];
    tag[`EB_TAG_INDEX] = crossing[11:0];
    tag[`EB_TAG_EMPTY] = 1'($urandom_range(0, 1));
    tag[`EB_TAG_ORBIT_START] = (crossing % 64) == 0;
    tag[`EB_TAG_COMMIT] = commit;
    tag[`EB_TAG_TEST_PULSE] = ($urandom_range(0, 49) == 0);
    tag[`EB_TAG_SYNC] = 1'b1;
    tag[`EB_TAG_VALID] = 1'b1;
    tag[`EB_TAG_SET] = set[1:0];
    tag[`EB_TAG_SETTLED] = 1'($urandom_range(0, 1));
    tag[`EB_TAG_SETS_ON] = 1'($urandom_range(0, 1));
    tag[`EB_TAG_RESTART] = (crossing % 64) == 0 && ($urandom_range(0, 3) == 0);
    return tag;
  endfunction

  // next random sample of a channel: noise, pulses, full scale and masks
  function automatic void next_sample(int c, output int d, output bit mask);
    int value;
    value = $urandom_range(0, 60) - 30;
    if (pulse_left[c] == 0 && $urandom_range(0, 99) < 9) begin
      case ($urandom_range(
          0, 9
      ))
        0, 1, 2: pulse_amplitude[c] = $urandom_range(20, 400);
        3, 4, 5, 6: pulse_amplitude[c] = $urandom_range(400, 16383);
        7: pulse_amplitude[c] = 16383;
        default: pulse_amplitude[c] = -int'($urandom_range(100, 16383));
      endcase
      pulse_left[c] = TAPS;
    end
    if (pulse_left[c] > 0) begin
      value += pulse_amplitude[c] * pulse_shape[TAPS-pulse_left[c]] / 100;
      pulse_left[c]--;
    end
    if ($urandom_range(0, 199) == 0) value = ($urandom_range(0, 1) != 0) ? 16383 : -16384;
    if (value > 16383) value = 16383;
    if (value < -16384) value = -16384;
    mask = ($urandom_range(0, 99) < 3);
    d = mask && ($urandom_range(0, 3) != 0) ? 0 : value;
  endfunction

  // corrections: mostly zero or small, often at the ends of the range
  function automatic int random_correction();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2: return 0;
      3: return S_MIN;
      4: return S_MAX;
      5, 6: return $urandom_range(0, 200) - 100;
      default: return $urandom_range(0, 8191) - 4096;
    endcase
  endfunction

  function automatic int random_coefficient();
    case ($urandom_range(
        0, 9
    ))
      0: return -512;
      1: return 511;
      2: return 0;
      3: return $urandom_range(0, 2) - 1;
      4, 5: return $urandom_range(0, 64) - 32;
      default: return $urandom_range(0, 1023) - 512;
    endcase
  endfunction

  // one clock: check what is due in this cycle, then clear the inputs
  task automatic next_cycle();
    @(negedge clk);
    cycle++;
    if (expect_y.exists(cycle)) begin
      checked++;
      if (fir_y !== expect_y[cycle][15:0] || fir_m5 !== expect_m5[cycle] || $signed(
              fir_s
          ) !== 13'(expect_s[cycle]) || fir_t5 !== expect_t5[cycle]) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR cycle %0d %s: y %0d m5 %0b s %0d t5 %0b, expected y %0d m5 %0b s %0d t5 %0b",
              cycle,
              expect_what[cycle],
              fir_y,
              fir_m5,
              $signed(
                  fir_s
              ),
              fir_t5,
              expect_y[cycle],
              expect_m5[cycle],
              expect_s[cycle],
              expect_t5[cycle]
          );
      end
      if (fir_corrected !== expect_corrected[cycle] ||
          (expect_set[cycle] >= 0 && fir_set !== 2'(expect_set[cycle]))) begin
        errors++;
        if (errors <= 20)
          $display(
              "ERROR cycle %0d %s: set %0d corrected %0b, expected set %0d corrected %0b",
              cycle,
              expect_what[cycle],
              fir_set,
              fir_corrected,
              expect_set[cycle],
              expect_corrected[cycle]
          );
      end
      if (expect_set[cycle] >= 0) set_checked[expect_set[cycle]]++;
      if (expect_corrected[cycle]) corrected_checked++;
      expect_set.delete(cycle);
      expect_corrected.delete(cycle);
      expect_y.delete(cycle);
      expect_m5.delete(cycle);
      expect_s.delete(cycle);
      expect_t5.delete(cycle);
      expect_what.delete(cycle);
    end
    if (setup_at.exists(cycle)) begin
      setup_pulses_checked++;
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
    // a correction arrives two cycles after its newest sample, junk otherwise
    if (corr_at.exists(cycle)) begin
      corr = 13'(corr_at[cycle]);
      corr_at.delete(cycle);
    end else corr = 13'($urandom());
    if (applied_at.exists(cycle)) begin
      corr_applied = applied_at[cycle];
      applied_at.delete(cycle);
    end else corr_applied = 1'($urandom());
    if (read_pending) begin
      reads_checked++;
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
    cfg_set_write = 1'b0;
    cfg_set_read = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_wstrb = '0;

    // the chain moves on, and the sample staged with tag_23 arrives
    for (int stage = CHAIN - 1; stage > 0; stage--) tag_history[stage] = tag_history[stage-1];
    tag_history[0] = tag_23;
    tag_24 = tag_23;
    tag_53 = tag_history[CHAIN-1];
    ped_d = 15'(staged_d);
    ped_mask = staged_mask;
    ped_played = staged_played;

    // invalid tag and junk sample unless a sample is driven in this cycle
    tag_23 = '0;
    staged_d = int'($urandom_range(0, 32767)) - 16384;
    staged_mask = 1'($urandom());
    staged_played = 1'($urandom());
  endtask

  // the chain is reset with the unit
  task automatic clear_chain();
    for (int stage = 0; stage < CHAIN; stage++) tag_history[stage] = '0;
    tag_23 = '0;
    tag_24 = '0;
    tag_53 = '0;
  endtask

  // configuration accesses, driven in the current cycle
  task automatic config_write(int slice, int slot, logic [3:0] word, logic [31:0] data,
                              logic [3:0] strobes);
    cfg_write = 1'b1;
    cfg_addr  = {slice[3:0], slot[3:0], word};
    cfg_wdata = data;
    cfg_wstrb = strobes;
    if (strobes != 4'hF) partial_writes++;
    if (slice == SLICE && slot < CHANNELS && word >= WORD_COEF01 && word <= WORD_COEF4) begin
      int index;
      index = int'(word) - int'(WORD_COEF01);
      for (int b = 0; b < 4; b++)
      if (strobes[b]) shadow_image[slot][0][index][8*b+:8] = data[8*b+:8];
      shadow_image[slot][0][index] &= word_mask(0, index);
    end
  endtask

  task automatic config_read(int slice, int slot, logic [3:0] word);
    cfg_read = 1'b1;
    cfg_addr = {slice[3:0], slot[3:0], word};
    read_pending = 1'b1;
    read_expect = 32'd0;
    if (slice == SLICE && slot < CHANNELS && word >= WORD_COEF01 && word <= WORD_COEF4)
      read_expect = shadow_image[slot][0][int'(word)-int'(WORD_COEF01)];
  endtask

  // Set blocks: the address holds the set in 3:2 and the word in 1:0. Set 0
  // and word 3 are not set words, and the unit leaves them alone.
  function automatic bit set_word_exists(int slice, int slot, int set, int word);
    return slice == SLICE && slot < CHANNELS && set != 0 && word < 3;
  endfunction

  task automatic config_set_write(int slice, int slot, int set, int word, logic [31:0] data,
                                  logic [3:0] strobes);
    cfg_set_write = 1'b1;
    cfg_addr = {slice[3:0], slot[3:0], set[1:0], word[1:0]};
    cfg_wdata = data;
    cfg_wstrb = strobes;
    set_writes++;
    if (strobes != 4'hF) set_partial_writes++;
    if (set_word_exists(slice, slot, set, word)) begin
      for (int b = 0; b < 4; b++)
      if (strobes[b]) shadow_image[slot][set][word][8*b+:8] = data[8*b+:8];
      shadow_image[slot][set][word] &= word_mask(set, word);
    end else set_accesses_unaddressed++;
  endtask

  task automatic config_set_read(int slice, int slot, int set, int word);
    cfg_set_read = 1'b1;
    cfg_addr = {slice[3:0], slot[3:0], set[1:0], word[1:0]};
    read_pending = 1'b1;
    read_expect = 32'd0;
    set_reads_checked++;
    if (set_word_exists(slice, slot, set, word)) read_expect = shadow_image[slot][set][word];
    else set_accesses_unaddressed++;
  endtask

  // the three words of one set, through the channel block for set 0
  task automatic write_set_words(int c, int set, logic [31:0] words[3]);
    for (int w = 0; w < 3; w++) begin
      next_cycle();
      if (set == 0) config_write(SLICE, c, WORD_COEF01 + 4'(w), words[w], 4'hF);
      else config_set_write(SLICE, c, set, w, words[w], 4'hF);
    end
  endtask

  function automatic void random_set_words(output logic [31:0] words[3]);
    words[0] = {6'd0, 10'(random_coefficient()), 6'd0, 10'(random_coefficient())};
    words[1] = {6'd0, 10'(random_coefficient()), 6'd0, 10'(random_coefficient())};
    words[2] = {12'd0, 4'($urandom_range(0, 15)), 6'd0, 10'(random_coefficient())};
  endfunction

  // four different sets in every channel
  task automatic load_random_sets();
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < SETS; k++) begin
        logic [31:0] words[3];
        bit repeated;
        do begin
          random_set_words(words);
          repeated = 1'b0;
          for (int other = 0; other < k; other++)
          if ((words[0] & MASK_COEF01) == shadow_image[c][other][0] &&
              (words[1] & MASK_COEF23) == shadow_image[c][other][1] &&
              (words[2] & MASK_SET_COEF4) == (shadow_image[c][other][2] & MASK_SET_COEF4))
            repeated = 1'b1;
        end while (repeated);
        write_set_words(c, k, words);
      end
    end
  endtask

  // every coefficient word of every set
  task automatic read_all_sets();
    for (int c = 0; c <= CHANNELS; c++) begin
      for (int k = 0; k < SETS; k++) begin
        for (int w = 0; w < 4; w++) begin
          next_cycle();
          if (k == 0 && w < 3) config_read(SLICE, c, WORD_COEF01 + 4'(w));
          else config_set_read(SLICE, c, k, w);
        end
      end
    end
  endtask

  task automatic random_config_write();
    int slice;
    int slot;
    int index;
    logic [31:0] data;
    logic [3:0] strobes;
    slice = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 15) : SLICE;
    slot = ($urandom_range(0, 9) == 0) ? 15 : $urandom_range(0, CHANNELS - 1);
    index = $urandom_range(0, 2);
    data = $urandom();
    data[9:0] = 10'(random_coefficient());
    if (index < 2) data[25:16] = 10'(random_coefficient());
    strobes = ($urandom_range(0, 3) == 0) ? 4'($urandom_range(0, 15)) : 4'hF;
    if ($urandom_range(0, 1) == 0) begin
      int set;
      int word;
      set  = ($urandom_range(0, 7) == 0) ? 0 : $urandom_range(1, 3);
      word = ($urandom_range(0, 9) == 0) ? 3 : index;
      config_set_write(slice, slot, set, word, data, strobes);
    end else if ($urandom_range(0, 19) == 0)
      config_write(slice, slot, 4'($urandom_range(0, 15)), data, strobes);
    else config_write(slice, slot, WORD_COEF01 + 4'(index), data, strobes);
  endtask

  task automatic random_config_read();
    int slice;
    int slot;
    logic [3:0] word;
    slice = ($urandom_range(0, 9) == 0) ? $urandom_range(0, 15) : SLICE;
    slot = $urandom_range(0, 15);
    word = ($urandom_range(0, 4) == 0) ? 4'($urandom_range(0, 15)) :
        WORD_COEF01 + 4'($urandom_range(0, 2));
    if ($urandom_range(0, 1) == 0) config_set_read(slice, slot, int'(word[3:2]), int'(word[1:0]));
    else config_read(slice, slot, word);
  endtask

  // Drive sample (c, x) of a crossing with the given set: its tag goes out
  // on tag_23 now, and the tag with the sample on tag_24 in the next cycle.
  task automatic drive_sample(int c, int x, int d, bit mask, bit commit, int correction = 0,
                              bit played = 1'b0, int set = 0);
    int y;
    bit m5;
    int s_out;
    bit t5;
    bit test_pulse;
    int due;
    due = cycle + LEAD + LATENCY;
    set_store[c].push_back(set);
    if (commit) begin
      bit changed;
      bit busy;
      bit [SETS-1:0] sets_changed;
      for (int k = 0; k < SETS; k++) sets_changed[k] = active_image[c][k] != shadow_image[c][k];
      changed = sets_changed != '0;
      if (changed && !sets_changed[0]) commits_set_only++;
      last_commit[c] = x;
      last_commit_sets[c] = sets_changed;
      active_image[c] = shadow_image[c];
      busy = 1'b0;
      for (int back = 1; back < TAPS; back++)
      if (x - back >= 0 && d_store[c][x-back] != 0) busy = 1'b1;
      if (changed && busy) mid_pulse_commits++;
      if (changed) begin
        commits_changed++;
        setup_at[cycle+LEAD+1] = c;
      end else commits_unchanged++;
    end
    tag_23 = make_tag(c, x, commit, set);
    test_pulse = tag_23[`EB_TAG_TEST_PULSE];
    d_store[c].push_back(d);
    mask_store[c].push_back(mask);
    taint_store[c].push_back(mask || test_pulse || played);
    mask_source_store[c].push_back(mask);
    pulse_source_store[c].push_back(test_pulse);
    played_source_store[c].push_back(played);
    staged_d = d;
    staged_mask = mask;
    staged_played = played;
    corr_at[cycle+LEAD+2] = correction;
    applied_at[cycle+LEAD+2] = 1'($urandom());
    expect_corrected[due] = applied_at[cycle+LEAD+2];
    expect_set[due] = (x >= 2) ? set_store[c][x-2] : -1;
    model_output(c, x, correction, y, m5, s_out, t5);
    expect_y[due] = y;
    expect_m5[due] = m5;
    expect_s[due] = s_out;
    expect_t5[due] = t5;
    expect_what[due] =
        $sformatf("channel %0d y[%0d] set %0d", c, x - 2, (x >= 2) ? set_store[c][x-2] : 0);
  endtask

  // invalid tags as the chain shows them after reset, with junk samples
  task automatic idle_cycles(int count);
    repeat (count) next_cycle();
  endtask

  task automatic apply_reset(int count);
    repeat (count) begin
      next_cycle();
      rst_n = 1'b0;
      clear_chain();
      model_reset();
    end
    next_cycle();
    rst_n = 1'b1;
  endtask

  // set of a crossing: runs of one set as in a train, sometimes one channel apart
  function automatic int crossing_set(int previous);
    if ($urandom_range(0, 3) == 0) return $urandom_range(0, SETS - 1);
    return previous;
  endfunction

  function automatic int channel_set(int set);
    return ($urandom_range(0, 9) == 0) ? $urandom_range(0, SETS - 1) : set;
  endfunction

  // random traffic with writes, reads and commits; a reset may cut it short
  task automatic random_section(int crossings, int reset_at);
    int first;
    int next_commit;
    int set;
    first = d_store[0].size();
    next_commit = first + $urandom_range(2, 6);
    set = 0;
    for (int x = first; x < first + crossings; x++) begin
      bit commit;
      commit = (x == next_commit);
      set = crossing_set(set);
      if (commit) next_commit = x + $urandom_range(2, 12);
      for (int c = 0; c < CHANNELS; c++) begin
        int d;
        bit mask;
        if ((x - first) * CHANNELS + c == reset_at) return;
        next_cycle();
        next_sample(c, d, mask);
        drive_sample(c, x, d, mask, commit, random_correction(), $urandom_range(0, 49) == 0,
                     channel_set(set));
        // shadow writes are held off in a commit crossing, as in the chip
        // the bus has one address, so a cycle carries a write or a read
        if (!commit && x + 1 != next_commit && $urandom_range(0, 3) == 0) random_config_write();
        else if ($urandom_range(0, 3) == 0) random_config_read();
      end
    end
  endtask

  // a pulse on every channel with a commit on its peak
  task automatic commit_mid_pulse();
    int base[TAPS] = '{900, 3000, 5000, 2500, 700};
    for (int c = 0; c < CHANNELS; c++) begin
      next_cycle();
      config_write(SLICE, c, WORD_COEF01, {6'd0, 10'(-512), 6'd0, 10'd511}, 4'hF);
      next_cycle();
      config_write(SLICE, c, WORD_COEF23, {6'd0, 10'd300, 6'd0, 10'(-7)}, 4'hF);
      next_cycle();
      config_write(SLICE, c, WORD_COEF4, {12'd0, 4'(c), 6'd0, 10'd511}, 4'hF);
    end
    for (int x = 0; x < 12; x++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        int d;
        d = (x >= 2 && x < 2 + TAPS) ? base[x-2] + 97 * c : 0;
        next_cycle();
        drive_sample(c, x, d, 1'b0, x == 4);
      end
    end
  endtask

  // corrections at the ends of their range on set-ups that reach the clip,
  // the clamp of s and drop 15, then a commit that changes nothing
  task automatic correction_corners();
    logic [31:0] words[5][3];
    words[0] = '{{6'd0, 10'd0, 6'd0, 10'd4}, 32'd0, 32'd0};
    words[1] = '{
        {6'd0, 10'd511, 6'd0, 10'd511},
        {6'd0, 10'd511, 6'd0, 10'd511},
        {12'd0, 4'd15, 6'd0, 10'd511}
    };
    words[2] = '{
        {6'd0, 10'(-512), 6'd0, 10'(-512)},
        {6'd0, 10'(-512), 6'd0, 10'(-512)},
        {12'd0, 4'd15, 6'd0, 10'(-512)}
    };
    words[3] = '{
        {6'd0, 10'd511, 6'd0, 10'd511},
        {6'd0, 10'd511, 6'd0, 10'd511},
        {12'd0, 4'd0, 6'd0, 10'd511}
    };
    words[4] = '{
        {6'd0, 10'(-512), 6'd0, 10'(-512)},
        {6'd0, 10'(-512), 6'd0, 10'(-512)},
        {12'd0, 4'd0, 6'd0, 10'(-512)}
    };
    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k < 3; k++) begin
        logic [31:0] data;
        if (c < 5) data = words[c][k];
        else begin
          data = {6'd0, 10'(random_coefficient()), 6'd0, 10'(random_coefficient())};
          if (k == 2) data[19:16] = 4'd15;
        end
        next_cycle();
        config_write(SLICE, c, WORD_COEF01 + 4'(k), data, 4'hF);
      end
    end
    for (int x = 0; x < 16; x++) begin
      for (int c = 0; c < CHANNELS; c++) begin
        int d;
        int correction;
        case (c)
          0: begin
            d = (x % 2 == 0) ? 16383 : 10;
            correction = (x % 2 == 0) ? S_MIN : S_MAX;
          end
          1, 2: begin
            d = (x < 8) ? 16383 : -16384;
            correction = (x % 2 == 0) ? S_MIN : S_MAX;
          end
          3, 4: begin
            d = (x % 4 == 3) ? -16384 : 16383;
            correction = random_correction();
          end
          default: begin
            d = $urandom_range(0, 32767) - 16384;
            correction = ($urandom_range(0, 1) != 0) ? S_MIN + $urandom_range(0, 50) :
                S_MAX - $urandom_range(0, 50);
          end
        endcase
        next_cycle();
        drive_sample(c, x, d, 1'b0, x == 0 || x == 9, correction);
      end
    end
  endtask

  // Set coefficients around commits. Four different sets per channel are
  // committed at crossing 2. Before the commit at B = 12 each channel changes
  // one of sets 1 to 3 (channels 12 to 14 rewrite the values in force), and
  // crossings B-2 and B-1 carry that set, so they take the new values. Before
  // B = 30 every set is rewritten with its own values, which is no change.
  // The writes go out one per sample cycle, so the tag stream has no gap, and
  // never in a commit crossing or the one before.
  typedef struct {
    int channel;
    int set;
    int word;
    logic [31:0] data;
  } planned_write_t;

  task automatic set_commit_section();
    localparam int FIRST_COMMIT = 2;
    localparam int SET_COMMIT = 12;
    localparam int SAME_COMMIT = 30;
    localparam int CROSSINGS = 36;
    int changed_set[CHANNELS];
    planned_write_t plan[$];
    int set;
    load_random_sets();
    for (int c = 0; c < CHANNELS; c++) changed_set[c] = 1 + c % 3;
    set = 0;
    for (int x = 0; x < CROSSINGS; x++) begin
      bit commit;
      bit quiet;
      commit = x == FIRST_COMMIT || x == SET_COMMIT || x == SAME_COMMIT;
      quiet = commit || x + 1 == FIRST_COMMIT || x + 1 == SET_COMMIT || x + 1 == SAME_COMMIT;
      set = crossing_set(set);

      if (x == FIRST_COMMIT + 1) begin
        for (int c = 0; c < CHANNELS; c++) begin
          logic [31:0] words[3];
          if (c < 12) random_set_words(words);
          else words = shadow_image[c][changed_set[c]];
          for (int w = 0; w < 3; w++) plan.push_back('{c, changed_set[c], w, words[w]});
        end
      end
      if (x == SET_COMMIT + 1) begin
        for (int c = 0; c < CHANNELS; c++)
        for (int k = 0; k < SETS; k++)
        for (int w = 0; w < 3; w++) plan.push_back('{c, k, w, shadow_image[c][k][w]});
      end

      for (int c = 0; c < CHANNELS; c++) begin
        int d;
        bit mask;
        int sample_set;
        next_cycle();
        next_sample(c, d, mask);
        sample_set = set;
        if (x == SET_COMMIT - 2 || x == SET_COMMIT - 1) sample_set = changed_set[c];
        drive_sample(c, x, d, mask, commit, random_correction(), 1'b0, sample_set);
        if (!quiet && plan.size() != 0) begin
          planned_write_t entry;
          entry = plan.pop_front();
          if (entry.set == 0)
            config_write(SLICE, entry.channel, WORD_COEF01 + 4'(entry.word), entry.data, 4'hF);
          else config_set_write(SLICE, entry.channel, entry.set, entry.word, entry.data, 4'hF);
        end else if ($urandom_range(0, 3) == 0) random_config_read();
      end
    end
    if (plan.size() != 0) begin
      errors++;
      $display("ERROR set commit section: %0d writes not issued", plan.size());
    end
  endtask

  // lfilter vectors: coefficients from the stimulus file, committed at crossing 0.
  // A header with a second number 3 gives a correction with every sample and
  // s with every expected output.
  task automatic vector_section(string stimulus_path, string expected_path);
    int stimulus;
    int expected;
    int crossings;
    int fields;
    string header;
    int values[TAPS+1];
    int d_row[CHANNELS];
    int mask_row[CHANNELS];
    int corr_row[CHANNELS];
    int y_file[CHANNELS];
    int m5_file[CHANNELS];
    int s_file[CHANNELS];

    stimulus = $fopen(stimulus_path, "r");
    if (stimulus == 0) $fatal(1, "FAIL eb_fir_tb: cannot open %s", stimulus_path);
    expected = $fopen(expected_path, "r");
    if (expected == 0)
      $fatal(1, "FAIL eb_fir_tb: cannot open %s (run dv/scripts/fir_vectors.py)", expected_path);
    if ($fgets(header, stimulus) == 0) $fatal(1, "FAIL eb_fir_tb: bad stimulus header");
    if ($sscanf(header, "%d", crossings) != 1) $fatal(1, "FAIL eb_fir_tb: bad stimulus header");
    if ($sscanf(header, "%d %d", crossings, fields) != 2) fields = 2;
    if (fields != 2 && fields != 3) $fatal(1, "FAIL eb_fir_tb: %0d fields per sample", fields);

    for (int c = 0; c < CHANNELS; c++) begin
      for (int k = 0; k <= TAPS; k++)
      if ($fscanf(stimulus, "%d", values[k]) != 1) $fatal(1, "FAIL eb_fir_tb: bad coefficients");
      next_cycle();
      config_write(SLICE, c, WORD_COEF01, {6'd0, 10'(values[1]), 6'd0, 10'(values[0])}, 4'hF);
      next_cycle();
      config_write(SLICE, c, WORD_COEF23, {6'd0, 10'(values[3]), 6'd0, 10'(values[2])}, 4'hF);
      next_cycle();
      config_write(SLICE, c, WORD_COEF4, {12'd0, 4'(values[5]), 6'd0, 10'(values[4])}, 4'hF);
      // the same filter in every set, drop bits included, which the set words ignore
      for (int k = 1; k < SETS; k++) begin
        next_cycle();
        config_set_write(SLICE, c, k, 0, {6'd0, 10'(values[1]), 6'd0, 10'(values[0])}, 4'hF);
        next_cycle();
        config_set_write(SLICE, c, k, 1, {6'd0, 10'(values[3]), 6'd0, 10'(values[2])}, 4'hF);
        next_cycle();
        config_set_write(SLICE, c, k, 2, {12'd0, 4'(values[5]), 6'd0, 10'(values[4])}, 4'hF);
      end
    end

    for (int x = 0; x < crossings; x++) begin
      int set;
      set = $urandom_range(0, SETS - 1);
      for (int c = 0; c < CHANNELS; c++) begin
        corr_row[c] = 0;
        if (fields == 3) begin
          if ($fscanf(stimulus, "%d %d %d", d_row[c], mask_row[c], corr_row[c]) != 3)
            $fatal(1, "FAIL eb_fir_tb: stimulus ends at crossing %0d", x);
        end else if ($fscanf(stimulus, "%d %d", d_row[c], mask_row[c]) != 2)
          $fatal(1, "FAIL eb_fir_tb: stimulus ends at crossing %0d", x);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        s_file[c] = 0;
        if (fields == 3) begin
          if ($fscanf(expected, "%d %d %d", y_file[c], m5_file[c], s_file[c]) != 3)
            $fatal(1, "FAIL eb_fir_tb: expected file ends at crossing %0d", x);
        end else if ($fscanf(expected, "%d %d", y_file[c], m5_file[c]) != 2)
          $fatal(1, "FAIL eb_fir_tb: expected file ends at crossing %0d", x);
      end
      for (int c = 0; c < CHANNELS; c++) begin
        int due;
        next_cycle();
        drive_sample(c, x, d_row[c], mask_row[c] != 0, x == 0, corr_row[c], 1'b0, channel_set(set));
        due = cycle + LEAD + LATENCY;
        // the model and the lfilter vectors must agree before the design is compared
        if (expect_y[due] != y_file[c] || expect_m5[due] != (m5_file[c] != 0) ||
            (fields == 3 && expect_s[due] != s_file[c])) begin
          errors++;
          if (errors <= 20)
            $display(
                "ERROR vector crossing %0d channel %0d: model y %0d m5 %0b s %0d, lfilter y %0d m5 %0d s %0d",
                x,
                c,
                expect_y[due],
                expect_m5[due],
                expect_s[due],
                y_file[c],
                m5_file[c],
                s_file[c]
            );
        end
        if (fields == 3) corr_vector_checked++;
        else vector_checked++;
      end
    end
    $fclose(stimulus);
    $fclose(expected);
  endtask

  initial begin
    int seed;
    string stimulus_path;
    string expected_path;
    string corr_stimulus_path;
    string corr_expected_path;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle   = 0;
    errors  = 0;
    checked = 0;
    rst_n   = 1'b0;
    clear_chain();
    staged_d = 0;
    staged_mask = 1'b0;
    staged_played = 1'b0;
    ped_d = '0;
    ped_mask = 1'b0;
    ped_played = 1'b0;
    corr = '0;
    cfg_write = 1'b0;
    cfg_read = 1'b0;
    cfg_set_write = 1'b0;
    cfg_set_read = 1'b0;
    cfg_addr = '0;
    cfg_wdata = '0;
    cfg_wstrb = '0;
    model_reset();

    // defaults after reset, then random traffic cut by resets
    apply_reset(3);
    idle_cycles(24);
    read_all_sets();
    random_section(40, -1);
    for (int r = 0; r < RESETS; r++) begin
      random_section(RANDOM_CROSSINGS / RESETS, $urandom_range(
                     0, RANDOM_CROSSINGS / RESETS * CHANNELS - 1));
      apply_reset($urandom_range(1, 4));
      idle_cycles($urandom_range(0, 30));
      if (r == 0) read_all_sets();
      load_random_sets();
    end
    random_section(RANDOM_CROSSINGS, -1);
    read_all_sets();

    apply_reset(2);
    idle_cycles(24);
    set_commit_section();

    apply_reset(2);
    idle_cycles(24);
    commit_mid_pulse();

    apply_reset(2);
    idle_cycles(24);
    correction_corners();

    if (!$value$plusargs("fir_stimulus=%s", stimulus_path))
      stimulus_path = "dv/tests/cases/fir_lfilter_stimulus.txt";
    if (!$value$plusargs("fir_expected=%s", expected_path))
      expected_path = "build/fir_lfilter_expected.txt";
    if (!$value$plusargs("fir_corr_stimulus=%s", corr_stimulus_path))
      corr_stimulus_path = "dv/tests/cases/fir_corr_stimulus.txt";
    if (!$value$plusargs("fir_corr_expected=%s", corr_expected_path))
      corr_expected_path = "build/fir_corr_expected.txt";
    apply_reset(2);
    idle_cycles(24);
    vector_section(stimulus_path, expected_path);
    apply_reset(2);
    idle_cycles(24);
    vector_section(corr_stimulus_path, corr_expected_path);
    idle_cycles(LATENCY + 2);

    if (expect_y.size() != 0) begin
      errors++;
      $display("ERROR %0d outputs never checked", expect_y.size());
    end

    // the stimulus must have reached the corners
    for (int drop = 0; drop < 16; drop++)
    if (drop_seen[drop] == 0) begin
      errors++;
      $display("ERROR drop %0d never exercised", drop);
    end
    if (min_coef_used == 0 || max_coef_used == 0 || saturated == 0 || clipped_negative == 0 ||
        masked_outputs == 0 || mid_pulse_commits == 0 || partial_writes == 0 || reads_checked == 0) begin
      errors++;
      $display("ERROR corner not reached: -512 %0d 511 %0d saturated %0d negative %0d",
               min_coef_used, max_coef_used, saturated, clipped_negative);
      $display("      masked %0d mid-pulse commits %0d partial writes %0d reads %0d",
               masked_outputs, mid_pulse_commits, partial_writes, reads_checked);
    end
    if (corr_large_drop15 == 0 || corr_clip_high == 0 || corr_clip_low == 0 || s_clamp_high == 0 ||
        s_clamp_low == 0 || taint_from_mask == 0 || taint_from_pulse == 0 ||
        taint_from_played == 0 || commits_changed == 0 || commits_unchanged == 0 ||
        setup_pulses_checked == 0 || corr_vector_checked == 0) begin
      errors++;
      $display("ERROR corner not reached: large corr at drop 15 %0d clip by corr high %0d low %0d",
               corr_large_drop15, corr_clip_high, corr_clip_low);
      $display("      s clamp high %0d low %0d taint from mask %0d test pulse %0d playback %0d",
               s_clamp_high, s_clamp_low, taint_from_mask, taint_from_pulse, taint_from_played);
      $display("      commits changed %0d unchanged %0d setup reports %0d corr vectors %0d",
               commits_changed, commits_unchanged, setup_pulses_checked, corr_vector_checked);
    end

    for (int k = 0; k < SETS; k++)
    if (set_outputs[k] == 0) begin
      errors++;
      $display("ERROR no output with data used set %0d", k);
    end
    if (set_writes == 0 || set_partial_writes == 0 || set_reads_checked == 0 ||
        set_accesses_unaddressed == 0 || commits_set_only == 0 || mixed_set_outputs == 0) begin
      errors++;
      $display("ERROR set corner not reached: writes %0d partial %0d reads %0d unaddressed %0d",
               set_writes, set_partial_writes, set_reads_checked, set_accesses_unaddressed);
      $display(
          "      commits changing sets 1 to 3 only %0d, outputs y[B-2], y[B-1] on a new set %0d",
          commits_set_only, mixed_set_outputs);
    end

    $display(
        "eb_fir_tb: %0d outputs checked (%0d against lfilter, %0d with corrections), %0d reads, %0d saturated, %0d clipped negative, %0d mid-pulse commits",
        checked, vector_checked, corr_vector_checked, reads_checked, saturated, clipped_negative,
        mid_pulse_commits);
    $display(
        "eb_fir_tb: %0d setup reports, %0d unchanged commits, corrections clipped high %0d low %0d, s clamped high %0d low %0d",
        setup_pulses_checked, commits_unchanged, corr_clip_high, corr_clip_low, s_clamp_high,
        s_clamp_low);
    $display(
        "eb_fir_tb: outputs by set %0d %0d %0d %0d, %0d set writes, %0d set reads, %0d set-only commits, %0d mixed outputs on a new set",
        set_outputs[0], set_outputs[1], set_outputs[2], set_outputs[3], set_writes,
        set_reads_checked, commits_set_only, mixed_set_outputs);
    $display("eb_fir_tb: fir_set checked by set %0d %0d %0d %0d, fir_corrected set %0d times",
             set_checked[0], set_checked[1], set_checked[2], set_checked[3], corrected_checked);
    for (int k = 0; k < SETS; k++)
    if (set_checked[k] == 0) begin
      errors++;
      $display("ERROR fir_set %0d never checked", k);
    end
    if (corrected_checked == 0) begin
      errors++;
      $display("ERROR fir_corrected never expected set");
    end
    if (errors != 0) $fatal(1, "FAIL eb_fir_tb: %0d errors", errors);
    $display("PASS eb_fir_tb");
    $finish;
  end

endmodule
