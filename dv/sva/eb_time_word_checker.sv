// Time words of the partner channels, on the result of eb_cal
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_time_word_checker #(
    parameter int SLICE = 0
) (
    input logic                  clk,
    input logic                  unit_rst_n,
    input logic                  ports_open,
    input logic                  oversampled,
    input logic                  valid,
    input logic [`EB_LANE_W-1:0] result_word,
    input logic [  `EB_ET_W-1:0] tower_et
);

  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // the word leaves a cycle after tag_78
  logic time_word_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) time_word_reg <= 1'b0;
    else time_word_reg <= (SLICE % 2 == 1) && valid && oversampled;
  end

  wire [9:0] time_field = result_word[9:0];
  wire identified = result_word[10];
  wire timed = result_word[`EB_TIME_TIMED];
  wire [`EB_TIME_T_W-1:0] t = result_word[`EB_TIME_T];

  a_word_needs_id :
  assert property (@(posedge clk) (time_word_reg && !identified) |-> time_field == '0)
  else $error("eb_cal slice %0d: time field %03h without id'", SLICE, time_field);

  a_word_zero_bits :
  assert property (@(posedge clk) time_word_reg |->
      (result_word[15] == 1'b0 && result_word[13:11] == 3'b000 && result_word[9:6] == 4'b0000))
  else $error("eb_cal slice %0d: time word %04h with a zero field set", SLICE, result_word);

  a_word_untimed_zero :
  assert property (@(posedge clk) (time_word_reg && !timed) |-> t == '0)
  else $error("eb_cal slice %0d: t = %0d on an untimed crossing", SLICE, $signed(t));

  a_word_range :
  assert property (@(posedge clk) time_word_reg |-> ($signed(
      t
  ) >= -`EB_TIME_LIMIT && $signed(
      t
  ) <= `EB_TIME_LIMIT))
  else $error("eb_cal slice %0d: t = %0d out of range", SLICE, $signed(t));

  // the tower slot of the frames carries the time field
  a_word_tower :
  assert property (@(posedge clk) time_word_reg |-> tower_et == time_field)
  else $error("eb_cal slice %0d: tower %03h, time field %03h", SLICE, tower_et, time_field);

endmodule

bind eb_cal eb_time_word_checker #(
    .SLICE(SLICE)
) u_time_word_checker (
    .clk        (clk),
    .unit_rst_n (rst_n),
    .ports_open (`EB_SVA_PORTS_OPEN),
    .oversampled(tag_78[`EB_TAG_OVERSAMPLED]),
    .valid      (tag_78[`EB_TAG_VALID]),
    .result_word(result_word),
    .tower_et   (tower_et)
);
