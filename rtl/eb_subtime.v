// Sub-crossing time of the partner channels of an odd slice. For crossing n
// we take a = y'[n-1] from the channel history, b = y[n] from the primary and
// c = y'[n] from our own filter, and find the vertex of the parabola through
// them as t = round(4N/D) limited to +-8, with N = c - a and D = 2b - a - c.
// A restoring division gives h = floor(8|N|/D) one bit per stage, and the
// timed conditions other than the identification travel beside it.
`include "eb_defs.vh"

module eb_subtime #(
    // taken like the other slice units, though no setting here needs it
    /* verilator lint_off UNUSEDPARAM */
    parameter SLICE = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // only the phase and valid fields of tag_60 and tag_76 are used, and the
    // valid of tag_60 travels with the data in place of tag_78
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [   `EB_TAG_W-1:0] tag_60,
    input  wire [   `EB_TAG_W-1:0] tag_76,
    input  wire [   `EB_TAG_W-1:0] tag_78,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `EB_Y_W-1:0] fir_y,
    input  wire [   `EB_SET_W-1:0] fir_set,
    input  wire                    fir_corrected,
    input  wire [     `EB_Y_W-1:0] link_y,
    input  wire                    link_corrected,
    input  wire                    sat_pulse,
    input  wire                    link_satpulse,
    output wire [`EB_TIME_T_W-1:0] time_t,
    output wire                    time_ok
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam PHASE_W = `EB_PHASE_W;
  localparam Y_W = `EB_Y_W;
  localparam SET_W = `EB_SET_W;
  localparam N_W = `EB_SUBTIME_N_W;
  localparam D_W = `EB_SUBTIME_D_W;
  localparam H_W = `EB_SUBTIME_H_W;
  localparam T_W = `EB_TIME_T_W;
  localparam REMAINDER_W = N_W + 2;
  localparam DIVISOR_W = D_W - 1;
  localparam COMPARE_W = DIVISOR_W + H_W - 1;
  localparam DIFFERENCE_W = COMPARE_W + 1;
  localparam VALUE_W = Y_W + SET_W + 1;

  // the time leaves the division at offset 68 and waits for the flags of 77
  localparam DELAY = `EB_OFF_TIME_OUT - 68;

  localparam [Y_W-1:0] Y_FULL = {Y_W{1'b1}};

  integer i;

  // channel of each tap
  wire [PHASE_W-1:0] value_channel = tag_60[`EB_TAG_PHASE];
  wire value_valid = tag_60[`EB_TAG_VALID] && (value_channel < CHANNELS);
  wire [PHASE_W-1:0] value_index = value_valid ? value_channel : {PHASE_W{1'b0}};

  wire [PHASE_W-1:0] pulse_channel = tag_76[`EB_TAG_PHASE];
  wire pulse_valid = tag_76[`EB_TAG_VALID] && (pulse_channel < CHANNELS);
  wire [PHASE_W-1:0] pulse_index = pulse_valid ? pulse_channel : {PHASE_W{1'b0}};

  // Channel history, 20 bits a channel. The value, set and correction bit of
  // y' are read and replaced at offset 60 and satpulse' at offset 76, in the
  // channel's own cycle. When the first BCR brings channel 0 in two cycles in
  // a row, the second read sees the entry written by the first.
  reg [VALUE_W-1:0] value_history_reg[0:CHANNELS-1];
  reg pulse_history_reg[0:CHANNELS-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        value_history_reg[i] <= {VALUE_W{1'b0}};
      end
    end else if (value_valid) begin
      value_history_reg[value_index] <= {fir_y, fir_set, fir_corrected};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        pulse_history_reg[i] <= 1'b0;
      end
    end else if (pulse_valid) begin
      pulse_history_reg[pulse_index] <= sat_pulse;
    end
  end

  // offset 61: inputs and the entry of n-1
  reg valid_61_reg;
  reg [Y_W-1:0] a_61_reg;
  reg [Y_W-1:0] b_61_reg;
  reg [Y_W-1:0] c_61_reg;
  reg [SET_W-1:0] set_a_61_reg;
  reg [SET_W-1:0] set_c_61_reg;
  reg corrected_a_61_reg;
  reg corrected_b_61_reg;
  reg corrected_c_61_reg;

  wire [VALUE_W-1:0] value_previous = value_history_reg[value_index];

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_61_reg <= 1'b0;
      a_61_reg <= {Y_W{1'b0}};
      b_61_reg <= {Y_W{1'b0}};
      c_61_reg <= {Y_W{1'b0}};
      set_a_61_reg <= {SET_W{1'b0}};
      set_c_61_reg <= {SET_W{1'b0}};
      corrected_a_61_reg <= 1'b0;
      corrected_b_61_reg <= 1'b0;
      corrected_c_61_reg <= 1'b0;
    end else begin
      valid_61_reg <= value_valid;
      {a_61_reg, set_a_61_reg, corrected_a_61_reg} <= value_previous;
      b_61_reg <= link_y;
      c_61_reg <= fir_y;
      set_c_61_reg <= fir_set;
      corrected_b_61_reg <= link_corrected;
      corrected_c_61_reg <= fir_corrected;
    end
  end

  // offset 62: independent adds and the value tests
  wire [N_W-1:0] c_minus_a = {1'b0, c_61_reg} - {1'b0, a_61_reg};
  wire [N_W-2:0] a_minus_c = a_61_reg - c_61_reg;
  wire [D_W-1:0] denominator = {1'b0, b_61_reg, 1'b0} - {2'b00, a_61_reg} - {2'b00, c_61_reg};

  wire clipped = (a_61_reg == {Y_W{1'b0}}) || (a_61_reg == Y_FULL) ||
      (b_61_reg == {Y_W{1'b0}}) || (b_61_reg == Y_FULL) ||
      (c_61_reg == {Y_W{1'b0}}) || (c_61_reg == Y_FULL);
  wire same_set = set_a_61_reg == set_c_61_reg;
  wire same_correction = (corrected_a_61_reg == corrected_b_61_reg) &&
      (corrected_b_61_reg == corrected_c_61_reg);

  reg [N_W-1:0] c_minus_a_62_reg;
  reg [N_W-2:0] a_minus_c_62_reg;
  reg [D_W-1:0] denominator_62_reg;
  reg values_ok_62_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      c_minus_a_62_reg   <= {N_W{1'b0}};
      a_minus_c_62_reg   <= {(N_W - 1) {1'b0}};
      denominator_62_reg <= {D_W{1'b0}};
      values_ok_62_reg   <= 1'b0;
    end else begin
      c_minus_a_62_reg   <= c_minus_a;
      a_minus_c_62_reg   <= a_minus_c;
      denominator_62_reg <= denominator;
      values_ok_62_reg   <= valid_61_reg && !clipped && same_set && same_correction;
    end
  end

  // offset 63: sign, magnitude and the first remainder
  wire negative = c_minus_a_62_reg[N_W-1];
  wire [N_W-2:0] magnitude = negative ? a_minus_c_62_reg : c_minus_a_62_reg[N_W-2:0];
  wire denominator_positive = !denominator_62_reg[D_W-1] && (|denominator_62_reg);

  reg negative_63_reg;
  reg ok_63_reg;
  reg [REMAINDER_W-1:0] remainder_63_reg;
  reg [DIVISOR_W-1:0] divisor_63_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      negative_63_reg <= 1'b0;
      ok_63_reg <= 1'b0;
      remainder_63_reg <= {REMAINDER_W{1'b0}};
      divisor_63_reg <= {DIVISOR_W{1'b0}};
    end else begin
      negative_63_reg <= negative;
      ok_63_reg <= values_ok_62_reg && denominator_positive;
      remainder_63_reg <= {magnitude, 3'b000};
      divisor_63_reg <= denominator_62_reg[DIVISOR_W-1:0];
    end
  end

  // offsets 64 to 67: quotient bits 3 to 0
  reg negative_div_reg[0:H_W-1];
  reg ok_div_reg[0:H_W-1];
  reg [REMAINDER_W-1:0] remainder_div_reg[0:H_W-1];
  reg [DIVISOR_W-1:0] divisor_div_reg[0:H_W-1];
  reg [H_W-1:0] quotient_div_reg[0:H_W-1];

  reg [REMAINDER_W-1:0] remainder_in[0:H_W-1];
  reg [DIVISOR_W-1:0] divisor_in[0:H_W-1];
  reg [H_W-1:0] quotient_in[0:H_W-1];
  reg [COMPARE_W-1:0] shifted_divisor[0:H_W-1];
  reg [DIFFERENCE_W-1:0] difference[0:H_W-1];
  reg quotient_bit[0:H_W-1];

  always @(*) begin
    remainder_in[0] = remainder_63_reg;
    divisor_in[0]   = divisor_63_reg;
    quotient_in[0]  = {H_W{1'b0}};
    for (i = 1; i < H_W; i = i + 1) begin
      remainder_in[i] = remainder_div_reg[i-1];
      divisor_in[i]   = divisor_div_reg[i-1];
      quotient_in[i]  = quotient_div_reg[i-1];
    end
    for (i = 0; i < H_W; i = i + 1) begin
      shifted_divisor[i] = {{(COMPARE_W - DIVISOR_W) {1'b0}}, divisor_in[i]} << (H_W - 1 - i);
      difference[i] = {{(DIFFERENCE_W - REMAINDER_W) {1'b0}}, remainder_in[i]} -
          {1'b0, shifted_divisor[i]};
      quotient_bit[i] = !difference[i][DIFFERENCE_W-1];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < H_W; i = i + 1) begin
        negative_div_reg[i] <= 1'b0;
        ok_div_reg[i] <= 1'b0;
        remainder_div_reg[i] <= {REMAINDER_W{1'b0}};
        divisor_div_reg[i] <= {DIVISOR_W{1'b0}};
        quotient_div_reg[i] <= {H_W{1'b0}};
      end
    end else begin
      negative_div_reg[0] <= negative_63_reg;
      ok_div_reg[0] <= ok_63_reg;
      for (i = 1; i < H_W; i = i + 1) begin
        negative_div_reg[i] <= negative_div_reg[i-1];
        ok_div_reg[i] <= ok_div_reg[i-1];
      end
      for (i = 0; i < H_W; i = i + 1) begin
        remainder_div_reg[i] <= quotient_bit[i] ? difference[i][REMAINDER_W-1:0] : remainder_in[i];
        divisor_div_reg[i]   <= divisor_in[i];
        quotient_div_reg[i]  <= {quotient_in[i][H_W-2:0], quotient_bit[i]};
      end
    end
  end

  // Offset 68: rounding and sign. A quotient of 16 or more leaves every
  // stage with a remainder of at least its divisor, so the division gives
  // h = 15 there without a separate limit test.
  wire [H_W-1:0] h = quotient_div_reg[H_W-1];
  wire [H_W-1:0] halved = {1'b0, h[H_W-1:1]} + {{(H_W - 1) {1'b0}}, h[0]};
  wire [T_W-1:0] rounded = {{(T_W - H_W) {1'b0}}, halved};
  wire [T_W-1:0] signed_time = negative_div_reg[H_W-1] ? -rounded : rounded;

  // delay to offset 77
  reg [T_W-1:0] time_delay_reg[0:DELAY-1];
  reg ok_delay_reg[0:DELAY-1];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < DELAY; i = i + 1) begin
        time_delay_reg[i] <= {T_W{1'b0}};
        ok_delay_reg[i]   <= 1'b0;
      end
    end else begin
      time_delay_reg[0] <= signed_time;
      ok_delay_reg[0]   <= ok_div_reg[H_W-1];
      for (i = 1; i < DELAY; i = i + 1) begin
        time_delay_reg[i] <= time_delay_reg[i-1];
        ok_delay_reg[i]   <= ok_delay_reg[i-1];
      end
    end
  end

  // offset 77: saturation of n and of n-1
  reg pulse_77_reg;
  reg pulse_previous_77_reg;
  reg link_pulse_77_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pulse_77_reg <= 1'b0;
      pulse_previous_77_reg <= 1'b0;
      link_pulse_77_reg <= 1'b0;
    end else begin
      pulse_77_reg <= sat_pulse;
      pulse_previous_77_reg <= pulse_history_reg[pulse_index];
      link_pulse_77_reg <= link_satpulse;
    end
  end

  // offset 78: result
  wire timed = ok_delay_reg[DELAY-1] && !pulse_77_reg && !pulse_previous_77_reg &&
      !link_pulse_77_reg;

  reg [T_W-1:0] time_t_reg;
  reg time_ok_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      time_t_reg  <= {T_W{1'b0}};
      time_ok_reg <= 1'b0;
    end else begin
      time_t_reg  <= timed ? time_delay_reg[DELAY-1] : {T_W{1'b0}};
      time_ok_reg <= timed;
    end
  end

  assign time_t  = time_t_reg;
  assign time_ok = time_ok_reg;

endmodule
