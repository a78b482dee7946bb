// Division and time bounds of eb_subtime
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_subtime_checker (
    input logic                       clk,
    input logic                       unit_rst_n,
    input logic                       ports_open,
    // offset 63: first remainder 8|N|, divisor D and the sign of N
    input logic [`EB_SUBTIME_N_W+1:0] remainder_63,
    input logic [`EB_SUBTIME_D_W-2:0] divisor_63,
    input logic                       negative_63,
    // quotient and remainder after each stage, stage 0 first
    input logic [`EB_SUBTIME_H_W-1:0] quotient_0,
    input logic [`EB_SUBTIME_H_W-1:0] quotient_1,
    input logic [`EB_SUBTIME_H_W-1:0] quotient_2,
    input logic [`EB_SUBTIME_H_W-1:0] quotient_3,
    input logic [`EB_SUBTIME_N_W+1:0] remainder_0,
    input logic [`EB_SUBTIME_N_W+1:0] remainder_1,
    input logic [`EB_SUBTIME_N_W+1:0] remainder_2,
    input logic [`EB_SUBTIME_N_W+1:0] remainder_3,
    // offset 68
    input logic [`EB_SUBTIME_H_W-1:0] h,
    input logic [`EB_SUBTIME_H_W-1:0] halved,
    input logic [   `EB_TIME_T_W-1:0] signed_time,
    // offset 78
    input logic [   `EB_TIME_T_W-1:0] time_t,
    input logic                       time_ok,
    // every other pipeline register, ORed, for the reset check
    input logic                       pipeline_any
);

  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int STAGES = `EB_SUBTIME_H_W;
  localparam longint H_MAX = (1 << STAGES) - 1;
  localparam longint LIMIT = `EB_TIME_LIMIT;
  // from the rounding at offset 68 to the result register at 78
  localparam int OUT_DELAY = `EB_OFF_TIME_OUT - 68 + 1;

  // operands of offset 63, carried beside the stages
  longint dividend_delay[STAGES];
  longint divisor_delay[STAGES];
  logic negative_delay[STAGES];
  logic [STAGES-1:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      filled <= {filled[STAGES-2:0], 1'b1};
    end
    dividend_delay[0] <= longint'(remainder_63);
    divisor_delay[0]  <= longint'(divisor_63);
    negative_delay[0] <= negative_63;
    for (int i = 1; i < STAGES; i++) begin
      dividend_delay[i] <= dividend_delay[i-1];
      divisor_delay[i]  <= divisor_delay[i-1];
      negative_delay[i] <= negative_delay[i-1];
    end
  end

  logic [STAGES-1:0] quotient[STAGES];
  longint remainder[STAGES];

  assign quotient[0]  = quotient_0;
  assign quotient[1]  = quotient_1;
  assign quotient[2]  = quotient_2;
  assign quotient[3]  = quotient_3;
  assign remainder[0] = longint'(remainder_0);
  assign remainder[1] = longint'(remainder_1);
  assign remainder[2] = longint'(remainder_2);
  assign remainder[3] = longint'(remainder_3);

  // After stage i the quotient holds its top i+1 bits, which is
  // floor(8|N| / (D << k)) with k = 3 - i, limited to all ones. Unless the
  // quotient was limited, the remainder is then below D << k.
  function automatic longint prefix_expected(longint dividend, longint divisor, int stage);
    longint shifted = divisor << (STAGES - 1 - stage);
    longint value = dividend / shifted;
    longint top = (longint'(1) << (stage + 1)) - 1;
    return (value > top) ? top : value;
  endfunction

  for (genvar stage = 0; stage < STAGES; stage++) begin : g_stage
    wire known = filled[stage] && divisor_delay[stage] != 0;
    wire limited = dividend_delay[stage] >= (divisor_delay[stage] << STAGES);
    wire [STAGES-1:0] prefix = quotient[stage] & STAGES'((1 << (stage + 1)) - 1);

    a_quotient_stage :
    assert property (@(posedge clk) known |-> longint'(prefix) == prefix_expected(
        dividend_delay[stage], divisor_delay[stage], stage
    ))
    else
      $error(
          "eb_subtime: stage %0d quotient %0d for 8|N| = %0d and D = %0d",
          stage,
          prefix,
          dividend_delay[stage],
          divisor_delay[stage]
      );

    a_remainder_stage :
    assert property (@(posedge clk) (known && !limited) |->
        remainder[stage] < (divisor_delay[stage] << (STAGES - 1 - stage)))
    else
      $error(
          "eb_subtime: stage %0d remainder %0d not below D << %0d, D = %0d",
          stage,
          remainder[stage],
          STAGES - 1 - stage,
          divisor_delay[stage]
      );
  end

  // h at offset 68 and its rounding
  longint h_expected;
  longint m_expected;
  logic [`EB_TIME_T_W-1:0] t_expected;

  always_comb begin
    h_expected = dividend_delay[STAGES-1] / divisor_delay[STAGES-1];
    if (h_expected > H_MAX) h_expected = H_MAX;
    m_expected = (dividend_delay[STAGES-1] + divisor_delay[STAGES-1]) / (2 * divisor_delay[STAGES-1]);
    if (m_expected > LIMIT) m_expected = LIMIT;
    t_expected = negative_delay[STAGES-1] ? -`EB_TIME_T_W'(m_expected) : `EB_TIME_T_W'(m_expected);
  end

  wire division_known = filled[STAGES-1] && divisor_delay[STAGES-1] != 0;

  a_h_value :
  assert property (@(posedge clk) division_known |-> longint'(h) == h_expected)
  else $error("eb_subtime: h = %0d, expected %0d", h, h_expected);

  a_m_bound :
  assert property (@(posedge clk) longint'(halved) <= LIMIT)
  else $error("eb_subtime: rounded magnitude %0d above %0d", halved, LIMIT);

  a_time_rounded :
  assert property (@(posedge clk) division_known |-> signed_time == t_expected)
  else
    $error(
        "eb_subtime: t = %0d at offset 68, expected %0d", $signed(signed_time), $signed(t_expected)
    );

  // the expected time, carried to the result
  logic [`EB_TIME_T_W-1:0] t_delay[OUT_DELAY];
  logic [OUT_DELAY-1:0] t_known;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_known <= '0;
    end else begin
      t_known <= {t_known[OUT_DELAY-2:0], division_known};
    end
    t_delay[0] <= t_expected;
    for (int i = 1; i < OUT_DELAY; i++) t_delay[i] <= t_delay[i-1];
  end

  longint time_value;

  assign time_value = longint'($signed(time_t));

  a_time_range :
  assert property (@(posedge clk) time_value >= -LIMIT && time_value <= LIMIT)
  else $error("eb_subtime: time %0d outside -%0d..%0d", $signed(time_t), LIMIT, LIMIT);

  a_time_zero_untimed :
  assert property (@(posedge clk) !time_ok |-> time_t == '0)
  else $error("eb_subtime: time %0d on an untimed crossing", $signed(time_t));

  // A timed crossing had D > 0, so its division is known.
  a_time_value :
  assert property (@(posedge clk) time_ok |-> t_known[OUT_DELAY-1] && time_t == t_delay[OUT_DELAY-1])
  else
    $error(
        "eb_subtime: timed result %0d, expected %0d", $signed(time_t), $signed(t_delay[OUT_DELAY-1])
    );

  // The reset clears the pipeline. Its data registers never reach the time
  // before the ok bits fill again, so only this check sees a wrong reset value.
  // The delay line is checked at its first stage, which the rest copies.
  a_reset_clears_pipeline :
  assert property (@(posedge clk) disable iff (1'b0) !unit_rst_n |=>
      remainder_63 == '0 && divisor_63 == '0 && !negative_63 &&
      quotient_0 == '0 && quotient_1 == '0 && quotient_2 == '0 && quotient_3 == '0 &&
      remainder_0 == '0 && remainder_1 == '0 && remainder_2 == '0 && remainder_3 == '0 &&
      !pipeline_any)
  else $error("eb_subtime: a division register is not zero after reset");

endmodule

bind eb_subtime eb_subtime_checker u_subtime_checker (
    .clk(clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .remainder_63(remainder_63_reg),
    .divisor_63(divisor_63_reg),
    .negative_63(negative_63_reg),
    .quotient_0(quotient_div_reg[0]),
    .quotient_1(quotient_div_reg[1]),
    .quotient_2(quotient_div_reg[2]),
    .quotient_3(quotient_div_reg[3]),
    .remainder_0(remainder_div_reg[0]),
    .remainder_1(remainder_div_reg[1]),
    .remainder_2(remainder_div_reg[2]),
    .remainder_3(remainder_div_reg[3]),
    .h(h),
    .halved(halved),
    .signed_time(signed_time),
    .time_t(time_t),
    .time_ok(time_ok),
    .pipeline_any(
      valid_61_reg || (|a_61_reg) || (|b_61_reg) || (|c_61_reg) || (|set_a_61_reg) ||
      (|set_c_61_reg) || corrected_a_61_reg || corrected_b_61_reg || corrected_c_61_reg ||
      (|c_minus_a_62_reg) || (|a_minus_c_62_reg) || (|denominator_62_reg) || values_ok_62_reg ||
      ok_63_reg || negative_div_reg[0] || negative_div_reg[1] || negative_div_reg[2] ||
      negative_div_reg[3] || ok_div_reg[0] || ok_div_reg[1] || ok_div_reg[2] || ok_div_reg[3] ||
      (|divisor_div_reg[0]) || (|divisor_div_reg[1]) || (|divisor_div_reg[2]) ||
      (|divisor_div_reg[3]) || (|time_delay_reg[0]) || ok_delay_reg[0] || pulse_77_reg ||
      pulse_previous_77_reg || link_pulse_77_reg || (|time_t_reg) || time_ok_reg)
);
