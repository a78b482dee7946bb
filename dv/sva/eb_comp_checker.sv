// Assertions on the compression encoder and packer: record timing, code form, bit order and hold
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_comp_encoder_checker #(
    parameter int STAGES = `EB_COMP_STAGES
) (
    input logic         clk,
    input logic         unit_rst_n,
    input logic         ports_open,
    input logic         advance,
    input logic         in_valid,
    input logic [  2:0] in_window,
    input logic         in_zs,
    input logic [127:0] in_words,
    input logic         out_valid,
    input logic [139:0] out_code,
    input logic [  7:0] out_length,
    input logic         out_busy
);

  localparam int CODE_W = 140;
  localparam int LENGTH_MIN = 17;

  // Checks start once the reset has reached the unit. In the chip the reset
  // tree starts from a random state, and the ports open only after it.
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // Length of a record by the option rule, from its inputs
  function automatic int record_length(input logic [2:0] window, input logic zs,
                                       input logic [127:0] words);
    int best;
    int length;
    int window_size;
    int difference;
    int mapped;
    logic flags;
    logic [1:0] word_flags;
    logic [15:0] result;

    window_size = int'(window);
    flags = 1'b0;
    for (int i = 0; i < window_size; i++) begin
      word_flags = words[127-16*i-:2];
      flags = flags | (|word_flags);
    end
    result = words[127-16*window_size-:16];

    best   = (zs ? 8 : 0) + 4 + 16 * (window_size + 1);
    for (int k = 0; k <= 13; k++) begin
      length = (zs ? 8 : 0) + 4 + 1 + (flags ? 2 * window_size : 0) + 14 + 1 + (result != 0 ? 16 : 0);
      for (int i = 1; i < window_size; i++) begin
        difference = int'(words[125-16*i-:14]) - int'(words[125-16*(i-1)-:14]);
        mapped = difference >= 0 ? 2 * difference : -2 * difference - 1;
        length += (mapped >> k) + 1 + k;
      end
      if (length < best) best = length;
    end
    return best;
  endfunction

  // Records move one stage at every advance, and the expected length goes with them.
  logic [STAGES-1:0] stage_valid;
  int                expected_length[$];
  int                records;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      expected_length.delete();
      records <= 0;
    end else if (advance) begin
      stage_valid <= {stage_valid[STAGES-2:0], in_valid};
      if (in_valid) expected_length.push_back(record_length(in_window, in_zs, in_words));
      if (out_valid) begin
        if (expected_length.size() == 0) begin
          $error("eb_comp_encoder: record left with none taken");
        end else begin
          if (int'(out_length) != expected_length[0]) begin
            $error("eb_comp_encoder: record of %0d bits, the option rule gives %0d", out_length,
                   expected_length[0]);
          end
          void'(expected_length.pop_front());
        end
      end
      records <= records + int'(in_valid) - int'(out_valid);
    end
  end

  a_stages :
  assert property (@(posedge clk) out_valid == stage_valid[STAGES-1])
  else $error("eb_comp_encoder: out_valid not %0d advances after in_valid", STAGES);

  a_length_range :
  assert property (@(posedge clk) out_valid |-> (int'(out_length) >= LENGTH_MIN && int'(out_length) <= CODE_W))
  else $error("eb_comp_encoder: code length %0d", $sampled(out_length));

  a_tail_zero :
  assert property (@(posedge clk) out_valid |-> ((out_code & ({CODE_W{1'b1}} >> out_length)) == '0))
  else $error("eb_comp_encoder: code bits set past its length of %0d", $sampled(out_length));

  a_held :
  assert property (@(posedge clk) (out_valid && !advance) |=> (out_valid && $stable(
      out_code
  ) && $stable(
      out_length
  )))
  else $error("eb_comp_encoder: code changed while advance was low");

  a_busy :
  assert property (@(posedge clk) (records != 0) |-> out_busy)
  else $error("eb_comp_encoder: busy low with %0d records inside", $sampled(records));

endmodule

module eb_comp_checker (
    input logic         clk,
    input logic         unit_rst_n,
    input logic         ports_open,
    input logic         code_valid,
    input logic [139:0] code,
    input logic [  7:0] code_length,
    input logic         hold,
    input logic         flush,
    input logic         beat_valid,
    input logic [ 63:0] beat_data,
    input logic         beat_ready,
    input logic         beat_room,
    input logic         empty
);

  localparam int CODE_W = 140;
  localparam int BEAT_W = 64;
  localparam int TWO_BEATS = 2 * BEAT_W;
  localparam int BUFFER_BITS = BEAT_W + CODE_W;
  localparam int LENGTH_MIN = 17;

  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  // Every bit taken waits in this list until a beat sends it. A beat sends
  // 64 bits, or under a flush the bits left, padded with zeros. The count is
  // a register of its own because the list changes before the properties
  // sample it.
  bit bits [$];
  int fill;

  always_ff @(posedge clk) begin
    int sent;

    if (!rst_n) begin
      bits.delete();
      fill <= 0;
    end else begin
      sent = 0;
      if (beat_valid && beat_ready) begin
        sent = bits.size() < BEAT_W ? bits.size() : BEAT_W;
        for (int i = 0; i < BEAT_W; i++) begin
          if (i < sent) begin
            if (beat_data[BEAT_W-1-i] != bits[0]) begin
              $error("eb_comp_pack: beat bit %0d is %b, code bit %b expected", BEAT_W - 1 - i,
                     beat_data[BEAT_W-1-i], bits[0]);
            end
            void'(bits.pop_front());
          end else if (beat_data[BEAT_W-1-i]) begin
            $error("eb_comp_pack: padding bit %0d set", BEAT_W - 1 - i);
          end
        end
      end
      if (code_valid && !hold) begin
        for (int i = 0; i < int'(code_length); i++) bits.push_back(code[CODE_W-1-i]);
      end
      fill <= bits.size();
    end
  end

  // beat_room of the cycle before, which the hold of this cycle was set from
  logic room_last;

  always_ff @(posedge clk) room_last <= rst_n && beat_room;

  // stream handshake
  a_beat_valid_held :
  assert property (@(posedge clk) (beat_valid && !beat_ready) |=> beat_valid)
  else $error("eb_comp_pack: beat_valid dropped without beat_ready");

  a_beat_data_stable :
  assert property (@(posedge clk) (beat_valid && !beat_ready) |=> $stable(beat_data))
  else $error("eb_comp_pack: beat_data changed while waiting for beat_ready");

  a_code_length :
  assert property (@(posedge clk) code_valid |-> (int'(code_length) >= LENGTH_MIN && int'(code_length) <= CODE_W))
  else $error("eb_comp_pack: code length %0d", $sampled(code_length));

  // fill, hold and empty
  a_fill_bound :
  assert property (@(posedge clk) fill <= BUFFER_BITS)
  else $error("eb_comp_pack: %0d bits waiting", $sampled(fill));

  a_hold_rule :
  assert property (@(posedge clk) hold == (fill > (room_last ? TWO_BEATS : BEAT_W)))
  else $error("eb_comp_pack: hold %b with %0d bits waiting", $sampled(hold), $sampled(fill));

  // Hold low with more than a beat waiting relies on beat_room: the beat
  // must leave in this cycle, or the next code overruns the buffer.
  a_room_kept :
  assert property (@(posedge clk) (!hold && fill > BEAT_W) |-> beat_ready)
  else $error("eb_comp_pack: beat_ready low with hold low and %0d bits waiting", $sampled(fill));

  a_empty_rule :
  assert property (@(posedge clk) empty == (fill == 0))
  else $error("eb_comp_pack: empty %b with %0d bits waiting", $sampled(empty), $sampled(fill));

  a_beat_has_bits :
  assert property (@(posedge clk) beat_valid |-> (fill != 0))
  else $error("eb_comp_pack: beat offered with no bits waiting");

  a_short_beat_flushed :
  assert property (@(posedge clk) (beat_valid && fill < BEAT_W) |-> flush)
  else $error("eb_comp_pack: beat of %0d bits offered without a flush", $sampled(fill));

  c_full_stalled :
  cover property (@(posedge clk) hold && !beat_ready);

  c_take_with_beat :
  cover property (@(posedge clk) code_valid && !hold && beat_valid && beat_ready && fill > BEAT_W);

endmodule

bind eb_comp_encoder eb_comp_encoder_checker #(
    .STAGES(`EB_COMP_STAGES)
) u_comp_encoder_checker (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .advance   (advance),
    .in_valid  (in_valid),
    .in_window (in_window),
    .in_zs     (in_zs),
    .in_words  (in_words),
    .out_valid (out_valid),
    .out_code  (out_code),
    .out_length(out_length),
    .out_busy  (out_busy)
);

bind eb_comp_pack eb_comp_checker u_comp_checker (
    .clk        (clk),
    .unit_rst_n (rst_n),
    .ports_open (`EB_SVA_PORTS_OPEN),
    .code_valid (code_valid),
    .code       (code),
    .code_length(code_length),
    .hold       (hold),
    .flush      (flush),
    .beat_valid (beat_valid),
    .beat_data  (beat_data),
    .beat_ready (beat_ready),
    .beat_room  (beat_room),
    .empty      (empty)
);
