`include "eb_defs.vh"

// Record encoder of compressed readout events. Each record is coded with the
// Rice option (k = 0 to 13) or the verbatim form that gives the shortest
// string, the lowest option on a tie, found from the lengths of all fifteen
// options by a compare tree over two stages. The fields of the chosen option
// are then shifted to end offsets from prefix sums of their lengths, in two
// steps, and ORed into the code. Every stage moves only when advance is high.
module eb_comp_encoder (
    input wire clk,
    input wire rst_n,

    input wire advance,

    input wire                          in_valid,
    input wire [`EB_COMP_CHANNEL_W-1:0] in_channel,
    input wire [      `EB_WINDOW_W-1:0] in_window,
    input wire                          in_zs,
    input wire [  `EB_COMP_WORDS_W-1:0] in_words,

    output wire                         out_valid,
    output wire [  `EB_COMP_CODE_W-1:0] out_code,
    output wire [`EB_COMP_LENGTH_W-1:0] out_length,
    output wire                         out_busy
);

  localparam HALF_W = 16;
  localparam HALVES = `EB_COMP_WORDS;
  localparam WORDS_W = `EB_COMP_WORDS_W;
  localparam RAW_W = `EB_COMP_FIRST_W;
  localparam ZIG_W = RAW_W + 1;
  localparam DIFFS = HALVES - 2;
  localparam FLAGS_W = 2 * (HALVES - 1);
  localparam RICE = `EB_COMP_K_MAX + 1;
  localparam OPTION_W = `EB_COMP_OPTION_W;
  localparam CHANNEL_W = `EB_COMP_CHANNEL_W;
  localparam WINDOW_W = `EB_WINDOW_W;
  localparam CODE_W = `EB_COMP_CODE_W;
  localparam LEN_W = `EB_COMP_LENGTH_W;
  localparam PART_W = ZIG_W + 2;
  localparam TOTAL_W = PART_W + 1;
  localparam TAIL_W = 1 + FLAGS_W + RAW_W;
  localparam TRAILER_W = 1 + HALF_W;
  localparam VALUE_W = RAW_W;
  localparam STEP = 16;
  localparam STEP_W = 4;
  localparam NEAR_W = VALUE_W + STEP - 1;
  localparam TRAILER_NEAR_W = TRAILER_W + STEP - 1;
  localparam CANDIDATE_W = LEN_W + OPTION_W;
  localparam BODY_W = CODE_W - CHANNEL_W - OPTION_W;

  localparam [LEN_W-1:0] LEN_MAX = {LEN_W{1'b1}};
  localparam [OPTION_W-1:0] VERBATIM = `EB_COMP_VERBATIM;

  // fixed field lengths
  localparam [LEN_W-1:0] CHANNEL_BITS = CHANNEL_W;
  localparam [LEN_W-1:0] HEAD_BITS = OPTION_W + 1 + RAW_W;
  localparam [LEN_W-1:0] RESULT_BITS = HALF_W;
  localparam [LEN_W-1:0] VERBATIM_BITS = OPTION_W + HALF_W;

  genvar i;
  genvar k;
  integer n;

  // stage 1: halfwords, differences and zigzag mapping

  wire [HALF_W-1:0] in_half[0:HALVES-1];
  wire [ZIG_W-1:0] in_m[1:DIFFS];
  wire [FLAGS_W-1:0] in_flags;
  wire [WORDS_W-1:0] in_words_used;

  generate
    for (i = 0; i < HALVES; i = i + 1) begin : g_half
      assign in_half[i] = in_words[WORDS_W-1-HALF_W*i-:HALF_W];
    end

    // the verbatim body, halfwords past the result word cleared
    assign in_words_used[WORDS_W-1-:HALF_W] = in_half[0];
    for (i = 1; i < HALVES; i = i + 1) begin : g_used
      localparam [WINDOW_W-1:0] INDEX = i;
      assign in_words_used[WORDS_W-1-HALF_W*i-:HALF_W] =
          (INDEX <= in_window) ? in_half[i] : {HALF_W{1'b0}};
    end

    for (i = 0; i < HALVES - 1; i = i + 1) begin : g_flags
      localparam [WINDOW_W-1:0] INDEX = i;
      assign in_flags[FLAGS_W-1-2*i-:2] = (INDEX < in_window) ? in_half[i][HALF_W-1-:2] : 2'b00;
    end

    for (i = 1; i <= DIFFS; i = i + 1) begin : g_diff
      localparam [WINDOW_W-1:0] INDEX = i;
      wire [ZIG_W-1:0] d = {1'b0, in_half[i][RAW_W-1:0]} - {1'b0, in_half[i-1][RAW_W-1:0]};
      wire [ZIG_W-1:0] m = {d[RAW_W-1:0], 1'b0} ^ {ZIG_W{d[RAW_W]}};
      assign in_m[i] = (INDEX < in_window) ? m : {ZIG_W{1'b0}};
    end
  endgenerate

  reg [HALF_W-1:0] in_result;

  always @(*) begin
    in_result = in_half[1];
    for (n = 2; n < HALVES; n = n + 1) begin
      if (in_window == n[WINDOW_W-1:0]) begin
        in_result = in_half[n];
      end
    end
  end

  reg diff_valid_reg;
  reg [CHANNEL_W-1:0] diff_channel_reg;
  reg [WINDOW_W-1:0] diff_window_reg;
  reg diff_zs_reg;
  reg [ZIG_W-1:0] diff_m_reg[1:DIFFS];
  reg [RAW_W-1:0] diff_first_reg;
  reg [FLAGS_W-1:0] diff_flags_reg;
  reg [HALF_W-1:0] diff_result_reg;
  reg [WORDS_W-1:0] diff_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      diff_valid_reg <= 1'b0;
    end else if (advance) begin
      diff_valid_reg <= in_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      diff_channel_reg <= in_channel;
      diff_window_reg  <= in_window;
      diff_zs_reg      <= in_zs;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        diff_m_reg[n] <= in_m[n];
      end
      diff_first_reg  <= in_half[0][RAW_W-1:0];
      diff_flags_reg  <= in_flags;
      diff_result_reg <= in_result;
      diff_words_reg  <= in_words_used;
    end
  end

  // stage 2: half sums of the shifted values, fixed length of each option

  wire diff_flag = |diff_flags_reg;
  wire diff_result_bit = |diff_result_reg;
  wire [LEN_W-1:0] diff_window_len = {{(LEN_W - WINDOW_W) {1'b0}}, diff_window_reg};
  wire [LEN_W-1:0] diff_head_len = (diff_zs_reg ? CHANNEL_BITS : {LEN_W{1'b0}}) + HEAD_BITS +
      (diff_flag ? {diff_window_len[LEN_W-2:0], 1'b0} : {LEN_W{1'b0}});
  wire [LEN_W-1:0] diff_base_len = diff_head_len + 1'b1 +
      (diff_result_bit ? RESULT_BITS : {LEN_W{1'b0}});
  wire [LEN_W-1:0] diff_verbatim_len = (diff_zs_reg ? CHANNEL_BITS : {LEN_W{1'b0}}) +
      VERBATIM_BITS + {diff_window_len[LEN_W-5:0], 4'h0};
  wire [LEN_W-1:0] diff_count = diff_window_len - 1'b1;

  // The flag bits sit left-aligned behind the flag bit, and the first sample
  // follows the 2W flag bits in use.
  wire [TAIL_W-1:0] diff_tail_first = {diff_first_reg, {(TAIL_W - RAW_W) {1'b0}}} >>
      (diff_flag ? {diff_window_reg, 1'b1} : {{WINDOW_W{1'b0}}, 1'b1});
  wire [TAIL_W-1:0] diff_tail = {diff_flag, diff_flags_reg, {RAW_W{1'b0}}} | diff_tail_first;

  reg part_valid_reg;
  reg [PART_W-1:0] part_low_reg[0:RICE-1];
  reg [PART_W-1:0] part_high_reg[0:RICE-1];
  reg [LEN_W-1:0] part_fixed_reg[0:RICE-1];
  reg [LEN_W-1:0] part_verbatim_len_reg;
  reg [LEN_W-1:0] part_head_len_reg;
  reg [CHANNEL_W-1:0] part_channel_reg;
  reg [WINDOW_W-1:0] part_window_reg;
  reg part_zs_reg;
  reg [ZIG_W-1:0] part_m_reg[1:DIFFS];
  reg [TAIL_W-1:0] part_tail_reg;
  reg [TRAILER_W-1:0] part_trailer_reg;
  reg [WORDS_W-1:0] part_words_reg;

  generate
    for (k = 0; k < RICE; k = k + 1) begin : g_part
      localparam [LEN_W-1:0] PER_DIFF = k + 1;
      wire [PART_W-1:0] q1 = {2'b00, diff_m_reg[1] >> k};
      wire [PART_W-1:0] q2 = {2'b00, diff_m_reg[2] >> k};
      wire [PART_W-1:0] q3 = {2'b00, diff_m_reg[3] >> k};
      wire [PART_W-1:0] q4 = {2'b00, diff_m_reg[4] >> k};
      wire [PART_W-1:0] q5 = {2'b00, diff_m_reg[5] >> k};
      wire [PART_W-1:0] q6 = {2'b00, diff_m_reg[6] >> k};
      wire [ LEN_W-1:0] fixed = diff_base_len + diff_count * PER_DIFF;

      always @(posedge clk) begin
        if (advance) begin
          part_low_reg[k]   <= q1 + q2 + q3;
          part_high_reg[k]  <= q4 + q5 + q6;
          part_fixed_reg[k] <= fixed;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      part_valid_reg <= 1'b0;
    end else if (advance) begin
      part_valid_reg <= diff_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      part_verbatim_len_reg <= diff_verbatim_len;
      part_head_len_reg     <= diff_head_len;
      part_channel_reg      <= diff_channel_reg;
      part_window_reg       <= diff_window_reg;
      part_zs_reg           <= diff_zs_reg;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        part_m_reg[n] <= diff_m_reg[n];
      end
      part_tail_reg    <= diff_tail;
      part_trailer_reg <= diff_result_bit ? {1'b1, diff_result_reg} : {TRAILER_W{1'b0}};
      part_words_reg   <= diff_words_reg;
    end
  end

  // stage 3: length of every option

  reg len_valid_reg;
  reg [LEN_W-1:0] len_option_reg[0:RICE];
  reg [LEN_W-1:0] len_head_len_reg;
  reg [CHANNEL_W-1:0] len_channel_reg;
  reg [WINDOW_W-1:0] len_window_reg;
  reg len_zs_reg;
  reg [ZIG_W-1:0] len_m_reg[1:DIFFS];
  reg [TAIL_W-1:0] len_tail_reg;
  reg [TRAILER_W-1:0] len_trailer_reg;
  reg [WORDS_W-1:0] len_words_reg;

  // Lengths past the longest record can never win, so they are held at the
  // all-ones value and the compares stay eight bits wide.
  generate
    for (k = 0; k < RICE; k = k + 1) begin : g_length
      wire [TOTAL_W-1:0] total = {1'b0, part_low_reg[k]} + {1'b0, part_high_reg[k]} +
          {{(TOTAL_W - LEN_W) {1'b0}}, part_fixed_reg[k]};

      always @(posedge clk) begin
        if (advance) begin
          len_option_reg[k] <= (|total[TOTAL_W-1:LEN_W]) ? LEN_MAX : total[LEN_W-1:0];
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      len_valid_reg <= 1'b0;
    end else if (advance) begin
      len_valid_reg <= part_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      len_option_reg[RICE] <= part_verbatim_len_reg;
      len_head_len_reg     <= part_head_len_reg;
      len_channel_reg      <= part_channel_reg;
      len_window_reg       <= part_window_reg;
      len_zs_reg           <= part_zs_reg;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        len_m_reg[n] <= part_m_reg[n];
      end
      len_tail_reg    <= part_tail_reg;
      len_trailer_reg <= part_trailer_reg;
      len_words_reg   <= part_words_reg;
    end
  end

  // stages 4 and 5: shortest option, the left one on a tie

  function [CANDIDATE_W-1:0] shorter;
    input [CANDIDATE_W-1:0] left;
    input [CANDIDATE_W-1:0] right;
    begin
      shorter = (right[CANDIDATE_W-1-:LEN_W] < left[CANDIDATE_W-1-:LEN_W]) ? right : left;
    end
  endfunction

  wire [CANDIDATE_W-1:0] candidate[0:RICE];

  generate
    for (k = 0; k < RICE; k = k + 1) begin : g_candidate
      localparam [OPTION_W-1:0] OPTION = k;
      assign candidate[k] = {len_option_reg[k], OPTION};
    end
  endgenerate
  assign candidate[RICE] = {len_option_reg[RICE], VERBATIM};

  wire [CANDIDATE_W-1:0] len_group[0:3];

  assign len_group[0] = shorter(
      shorter(candidate[0], candidate[1]), shorter(candidate[2], candidate[3])
  );
  assign len_group[1] = shorter(
      shorter(candidate[4], candidate[5]), shorter(candidate[6], candidate[7])
  );
  assign len_group[2] = shorter(
      shorter(candidate[8], candidate[9]), shorter(candidate[10], candidate[11])
  );
  assign len_group[3] = shorter(shorter(candidate[12], candidate[13]), candidate[14]);

  reg group_valid_reg;
  reg [CANDIDATE_W-1:0] group_best_reg[0:3];
  reg [LEN_W-1:0] group_head_len_reg;
  reg [CHANNEL_W-1:0] group_channel_reg;
  reg [WINDOW_W-1:0] group_window_reg;
  reg group_zs_reg;
  reg [ZIG_W-1:0] group_m_reg[1:DIFFS];
  reg [TAIL_W-1:0] group_tail_reg;
  reg [TRAILER_W-1:0] group_trailer_reg;
  reg [WORDS_W-1:0] group_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      group_valid_reg <= 1'b0;
    end else if (advance) begin
      group_valid_reg <= len_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      for (n = 0; n < 4; n = n + 1) begin
        group_best_reg[n] <= len_group[n];
      end
      group_head_len_reg <= len_head_len_reg;
      group_channel_reg  <= len_channel_reg;
      group_window_reg   <= len_window_reg;
      group_zs_reg       <= len_zs_reg;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        group_m_reg[n] <= len_m_reg[n];
      end
      group_tail_reg    <= len_tail_reg;
      group_trailer_reg <= len_trailer_reg;
      group_words_reg   <= len_words_reg;
    end
  end

  wire [CANDIDATE_W-1:0] group_best = shorter(
      shorter(group_best_reg[0], group_best_reg[1]), shorter(group_best_reg[2], group_best_reg[3])
  );

  reg pick_valid_reg;
  reg [OPTION_W-1:0] pick_option_reg;
  reg [LEN_W-1:0] pick_len_reg;
  reg [LEN_W-1:0] pick_head_len_reg;
  reg [CHANNEL_W-1:0] pick_channel_reg;
  reg [WINDOW_W-1:0] pick_window_reg;
  reg pick_zs_reg;
  reg [ZIG_W-1:0] pick_m_reg[1:DIFFS];
  reg [TAIL_W-1:0] pick_tail_reg;
  reg [TRAILER_W-1:0] pick_trailer_reg;
  reg [WORDS_W-1:0] pick_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg <= 1'b0;
    end else if (advance) begin
      pick_valid_reg <= group_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      pick_option_reg   <= group_best[OPTION_W-1:0];
      pick_len_reg      <= group_best[CANDIDATE_W-1-:LEN_W];
      pick_head_len_reg <= group_head_len_reg;
      pick_channel_reg  <= group_channel_reg;
      pick_window_reg   <= group_window_reg;
      pick_zs_reg       <= group_zs_reg;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        pick_m_reg[n] <= group_m_reg[n];
      end
      pick_tail_reg    <= group_tail_reg;
      pick_trailer_reg <= group_trailer_reg;
      pick_words_reg   <= group_words_reg;
    end
  end

  // stage 6: fields of the chosen option

  wire pick_verbatim = (pick_option_reg == VERBATIM);
  wire [LEN_W-1:0] pick_step = {{(LEN_W - OPTION_W) {1'b0}}, pick_option_reg} + 1'b1;

  wire [BODY_W-1:0] pick_body = pick_verbatim ? pick_words_reg :
      {pick_tail_reg, {(BODY_W - TAIL_W) {1'b0}}};
  wire [CODE_W-1:0] pick_head = pick_zs_reg ? {pick_channel_reg, pick_option_reg, pick_body} :
      {pick_option_reg, pick_body, {CHANNEL_W{1'b0}}};

  reg field_valid_reg;
  reg [LEN_W-1:0] field_len_reg;
  reg [CODE_W-1:0] field_head_reg;
  reg [TRAILER_W-1:0] field_trailer_reg;
  reg [VALUE_W-1:0] field_value_reg[1:DIFFS];
  reg [LEN_W-1:0] field_unary_reg[1:DIFFS];
  reg [LEN_W-1:0] field_base_reg[1:DIFFS];

  // Runs are kept to eight bits. The chosen record is at most 140 bits, so
  // the runs of a Rice winner are short, and the far longer runs of the other
  // options are never placed.
  wire [VALUE_W-1:0] pick_low_mask = ~({VALUE_W{1'b1}} << pick_option_reg);
  wire [VALUE_W-1:0] pick_stop_bit = {{(VALUE_W - 1) {1'b0}}, 1'b1} << pick_option_reg;

  generate
    for (i = 1; i <= DIFFS; i = i + 1) begin : g_field
      localparam [WINDOW_W-1:0] INDEX = i;
      localparam [LEN_W-1:0] COUNT = i;
      wire used = !pick_verbatim && (INDEX < pick_window_reg);
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ZIG_W-1:0] unary = pick_m_reg[i] >> pick_option_reg;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [VALUE_W-1:0] value = (pick_low_mask & pick_m_reg[i][VALUE_W-1:0]) | pick_stop_bit;
      wire [LEN_W-1:0] base = pick_head_len_reg + COUNT * pick_step;

      always @(posedge clk) begin
        if (advance) begin
          field_value_reg[i] <= used ? value : {VALUE_W{1'b0}};
          field_unary_reg[i] <= used ? unary[LEN_W-1:0] : {LEN_W{1'b0}};
          field_base_reg[i]  <= base;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      field_valid_reg <= 1'b0;
    end else if (advance) begin
      field_valid_reg <= pick_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      field_len_reg     <= pick_len_reg;
      field_head_reg    <= pick_head;
      field_trailer_reg <= pick_verbatim ? {TRAILER_W{1'b0}} : pick_trailer_reg;
    end
  end

  // stage 7: end offset of every difference code

  // prefix sums of the unary runs as a tree of three adder levels
  wire [LEN_W-1:0] run_12 = field_unary_reg[1] + field_unary_reg[2];
  wire [LEN_W-1:0] run_34 = field_unary_reg[3] + field_unary_reg[4];
  wire [LEN_W-1:0] run_56 = field_unary_reg[5] + field_unary_reg[6];
  wire [LEN_W-1:0] run_1234 = run_12 + run_34;

  wire [LEN_W-1:0] field_end[1:DIFFS];

  assign field_end[1] = field_base_reg[1] + field_unary_reg[1];
  assign field_end[2] = field_base_reg[2] + run_12;
  assign field_end[3] = (field_base_reg[3] + field_unary_reg[3]) + run_12;
  assign field_end[4] = (field_base_reg[4] + run_34) + run_12;
  assign field_end[5] = (field_base_reg[5] + field_unary_reg[5]) + run_1234;
  assign field_end[6] = (field_base_reg[6] + run_56) + run_1234;

  reg end_valid_reg;
  reg [LEN_W-1:0] end_len_reg;
  reg [CODE_W-1:0] end_head_reg;
  reg [TRAILER_W-1:0] end_trailer_reg;
  reg [VALUE_W-1:0] end_value_reg[1:DIFFS];
  reg [LEN_W-1:0] end_offset_reg[1:DIFFS];

  always @(posedge clk) begin
    if (!rst_n) begin
      end_valid_reg <= 1'b0;
    end else if (advance) begin
      end_valid_reg <= field_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      end_len_reg     <= field_len_reg;
      end_head_reg    <= field_head_reg;
      end_trailer_reg <= field_trailer_reg;
      for (n = 1; n <= DIFFS; n = n + 1) begin
        end_value_reg[n]  <= field_value_reg[n];
        end_offset_reg[n] <= field_end[n];
      end
    end
  end

  // stage 8: shift by the low bits of the end offset

  reg near_valid_reg;
  reg [CODE_W-1:0] near_head_reg;
  reg [LEN_W-1:0] near_len_reg;
  reg [TRAILER_NEAR_W-1:0] near_trailer_reg;
  reg [NEAR_W-1:0] near_value_reg[1:DIFFS];
  reg [LEN_W-STEP_W-1:0] near_step_reg[1:DIFFS];
  reg [LEN_W-STEP_W-1:0] near_trailer_step_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      near_valid_reg <= 1'b0;
    end else if (advance) begin
      near_valid_reg <= end_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      near_head_reg <= end_head_reg;
      near_len_reg <= end_len_reg;
      near_trailer_reg <= {end_trailer_reg, {(STEP - 1) {1'b0}}} >> end_len_reg[STEP_W-1:0];
      near_trailer_step_reg <= end_len_reg[LEN_W-1:STEP_W];
      for (n = 1; n <= DIFFS; n = n + 1) begin
        near_value_reg[n] <= {end_value_reg[n], {(STEP - 1) {1'b0}}} >> end_offset_reg[n][STEP_W-1:0];
        near_step_reg[n] <= end_offset_reg[n][LEN_W-1:STEP_W];
      end
    end
  end

  // stage 9: shift by multiples of 16 and merge

  // A field that ends at offset e has its last bit at code bit 140 - e, which
  // is where a right shift by e moves bit 140 of {value, 140 zeros}.
  localparam FAR_W = CODE_W + NEAR_W - STEP + 1;
  localparam TRAILER_FAR_W = CODE_W + TRAILER_NEAR_W - STEP + 1;

  reg [CODE_W-1:0] near_code;

  /* verilator lint_off UNUSEDSIGNAL */
  reg [FAR_W-1:0] far_value;
  reg [TRAILER_FAR_W-1:0] far_trailer;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    far_trailer = {near_trailer_reg, {(TRAILER_FAR_W - TRAILER_NEAR_W) {1'b0}}} >>
        {near_trailer_step_reg, {STEP_W{1'b0}}};
    near_code = near_head_reg | far_trailer[CODE_W-1:0];
    for (n = 1; n <= DIFFS; n = n + 1) begin
      far_value = {near_value_reg[n], {(FAR_W - NEAR_W) {1'b0}}} >> {near_step_reg[n], {STEP_W{1'b0}}};
      near_code = near_code | far_value[CODE_W-1:0];
    end
  end

  reg out_valid_reg;
  reg [CODE_W-1:0] out_code_reg;
  reg [LEN_W-1:0] out_length_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else if (advance) begin
      out_valid_reg <= near_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      out_code_reg   <= near_code;
      out_length_reg <= near_len_reg;
    end
  end

  assign out_valid = out_valid_reg;
  assign out_code = out_code_reg;
  assign out_length = out_length_reg;
  assign out_busy   = diff_valid_reg || part_valid_reg || len_valid_reg || group_valid_reg ||
      pick_valid_reg || field_valid_reg || end_valid_reg || near_valid_reg || out_valid_reg;

endmodule
