// Formal harness of the compression encoder and packer: every code bit taken leaves once, in order
`include "eb_defs.vh"

module eb_comp_formal #(
    parameter int STAGES = `EB_COMP_STAGES
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic                          in_valid,
    input logic [`EB_COMP_CHANNEL_W-1:0] in_channel,
    input logic [      `EB_WINDOW_W-1:0] in_window,
    input logic                          in_zs,
    input logic [  `EB_COMP_WORDS_W-1:0] in_words,
    input logic                          free_code_valid,
    input logic [   `EB_COMP_CODE_W-1:0] free_code,
    input logic [ `EB_COMP_LENGTH_W-1:0] free_code_length,
    input logic                          flush,
    input logic                          beat_ready,
    input logic                          beat_room,
    input logic                          pick,
    input logic [ `EB_COMP_LENGTH_W-1:0] pick_offset
);

  localparam int CODE_W = `EB_COMP_CODE_W;
  localparam int LENGTH_W = `EB_COMP_LENGTH_W;
  localparam int BEAT_W = `EB_AXIS_W;
  localparam int TWO_BEATS = 2 * BEAT_W;
  localparam int BUFFER_BITS = BEAT_W + CODE_W;
  localparam int LENGTH_MIN = 17;
  localparam int FILL_W = 9;
  localparam int BEAT_COUNT_W = 7;

  // A beat that is due (a full beat waiting, or the last bits of a flush)
  // must be offered within this many cycles.
  localparam int BEAT_WAIT_MAX = 2;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // encoder, stepped as the integrator steps it
  logic                code_valid;
  logic [  CODE_W-1:0] code;
  logic [LENGTH_W-1:0] code_length;
  logic                hold;
  logic                advance;
  logic                encoder_busy;

  assign advance = !hold;

`ifdef EB_FORMAL_FREE_CODES
  assign code_valid   = free_code_valid;
  assign code         = free_code;
  assign code_length  = free_code_length;
  assign encoder_busy = 1'b0;
`else
  eb_comp_encoder u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .in_valid  (in_valid),
      .in_channel(in_channel),
      .in_window (in_window),
      .in_zs     (in_zs),
      .in_words  (in_words),
      .out_valid (code_valid),
      .out_code  (code),
      .out_length(code_length),
      .out_busy  (encoder_busy)
  );
`endif

  logic              beat_valid;
  logic [BEAT_W-1:0] beat_data;
  logic              empty;

  eb_comp_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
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

  // beat_room is a promise about the next cycle's beat_ready, which the
  // stream FIFO keeps in the integration. We assume it here: when beat_room
  // was high in the cycle before, beat_ready is high now.
  logic room_last_reg;

  always_ff @(posedge clk) room_last_reg <= rst_n && beat_room;

  always_comb begin
    if (started && rst_n) begin
      if (room_last_reg) assume (beat_ready);
    end
  end

  // records in the encoder
  logic [STAGES-1:0] stage_valid_reg;
  logic              encoder_empty;

  always_ff @(posedge clk) begin
    if (!rst_n) stage_valid_reg <= '0;
    else if (advance) stage_valid_reg <= {stage_valid_reg[STAGES-2:0], in_valid};
  end

`ifdef EB_FORMAL_FREE_CODES
  assign encoder_empty = 1'b1;
`else
  assign encoder_empty = stage_valid_reg == '0;
`endif

  // Bits waiting in the packer: a code adds its length, and a beat sends 64
  // of them, or the last ones of a flush.
  logic [      FILL_W-1:0] waiting_reg;
  logic [      FILL_W-1:0] waiting_sent;
  logic [      FILL_W-1:0] waiting_next;
  logic [BEAT_COUNT_W-1:0] beat_bits;
  logic                    take;
  logic                    transfer;

  assign take = code_valid && !hold;
  assign transfer = beat_valid && beat_ready;
  assign beat_bits = waiting_reg >= FILL_W'(BEAT_W) ? BEAT_COUNT_W'(BEAT_W) : BEAT_COUNT_W'(waiting_reg);
  assign waiting_sent = waiting_reg - (transfer ? FILL_W'(beat_bits) : '0);
  assign waiting_next = waiting_sent + (take ? FILL_W'(code_length) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) waiting_reg <= '0;
    else waiting_reg <= waiting_next;
  end

  // A flush lasts until every bit taken before it has been sent.
  logic flush_pending_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) flush_pending_reg <= 1'b0;
    else flush_pending_reg <= (flush_pending_reg || flush) && waiting_next != '0;
  end

  // The integrator raises flush once the encoder is empty, after the last
  // record of an event, holds it until the packer is empty, and starts the
  // next event only then.
  always_comb begin
    if (started && rst_n) begin
      if (flush) assume (encoder_empty && !code_valid);
      if (flush_pending_reg) assume (flush);
      if (flush) assume (!in_valid);
    end
  end

  // One bit of one code, picked by the solver when the code is taken. We
  // follow it by the bits in front of it in the packer.
  logic              watch_start;
  logic              watching_reg;
  logic [FILL_W-1:0] ahead_reg;
  logic              value_reg;
  logic              picked_out;

  assign watch_start = take && pick && !watching_reg && pick_offset < code_length;
  assign picked_out  = watching_reg && transfer && ahead_reg < FILL_W'(beat_bits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_reg <= 1'b0;
    end else if (watch_start) begin
      watching_reg <= 1'b1;
      ahead_reg    <= waiting_sent + FILL_W'(pick_offset);
      value_reg    <= code[CODE_W-1-pick_offset];
    end else if (watching_reg && transfer) begin
      if (picked_out) watching_reg <= 1'b0;
      else ahead_reg <= ahead_reg - FILL_W'(beat_bits);
    end
  end

  // cycles that a due beat has waited
  logic       beat_due;
  logic [1:0] beat_wait_reg;

  assign beat_due = waiting_reg >= FILL_W'(BEAT_W) || (flush && waiting_reg != '0);

  always_ff @(posedge clk) begin
    if (!rst_n || !beat_due || beat_valid) beat_wait_reg <= '0;
    else if (beat_wait_reg != 2'd3) beat_wait_reg <= beat_wait_reg + 1'b1;
  end

  // previous cycle of both handshakes
  logic                held_reg;
  logic [  BEAT_W-1:0] held_data_reg;
  logic                code_held_reg;
  logic [  CODE_W-1:0] held_code_reg;
  logic [LENGTH_W-1:0] held_length_reg;

  always_ff @(posedge clk) begin
    held_reg        <= rst_n && beat_valid && !beat_ready;
    held_data_reg   <= beat_data;
    code_held_reg   <= rst_n && code_valid && hold;
    held_code_reg   <= code;
    held_length_reg <= code_length;
  end

  // codes as the encoder gives them
  logic code_ok;

  assign code_ok = code_length >= LENGTH_W'(LENGTH_MIN) && code_length <= LENGTH_W'(CODE_W) &&
      (code & ({CODE_W{1'b1}} >> code_length)) == '0;

`ifdef EB_FORMAL_FREE_CODES
  always_comb begin
    if (started && rst_n) begin
      if (code_valid) assume (code_ok);
      if (code_held_reg)
        assume (code_valid && code == held_code_reg && code_length == held_length_reg);
    end
  end
`else
  always_comb begin
    if (started && rst_n) begin
      assume (in_window != '0);
`ifdef EB_FORMAL_ASSUME_CODES
      if (code_valid) assume (code_ok);
`else
      a_code_ok : assert (!code_valid || code_ok);
`endif
      a_stages : assert (code_valid == stage_valid_reg[STAGES-1]);
      a_code_held :
      assert (!code_held_reg || (code_valid && code == held_code_reg && code_length == held_length_reg));
      a_busy : assert (encoder_empty || encoder_busy);
    end
  end

  // induction helper on the encoder's valid bits
  always_comb begin
    if (started && rst_n) begin
      h_stages :
      assert ({
        u_encoder.out_valid_reg,
        u_encoder.near_valid_reg,
        u_encoder.end_valid_reg,
        u_encoder.field_valid_reg,
        u_encoder.pick_valid_reg,
        u_encoder.group_valid_reg,
        u_encoder.len_valid_reg,
        u_encoder.part_valid_reg,
        u_encoder.diff_valid_reg
      } == stage_valid_reg);
    end
  end
`endif

  always_comb begin
    if (started && rst_n) begin
      // every bit once and in order
      a_picked_bit : assert (!picked_out || beat_data[BEAT_W-1-ahead_reg] == value_reg);
      a_picked_waits : assert (!watching_reg || ahead_reg < waiting_reg);
      a_beat_has_bits : assert (!beat_valid || waiting_reg != '0);
      a_short_beat_flushed : assert (!beat_valid || waiting_reg >= FILL_W'(BEAT_W) || flush);
      a_padding_zero : assert (!beat_valid || (beat_data & ({BEAT_W{1'b1}} >> beat_bits)) == '0);

      // buffer, hold and empty
      a_fill_bound : assert (waiting_reg <= FILL_W'(BUFFER_BITS));
      a_hold_rule :
      assert (hold == (waiting_reg > (room_last_reg ? FILL_W'(TWO_BEATS) : FILL_W'(BEAT_W))));
      a_room_kept : assert (hold || waiting_reg <= FILL_W'(BEAT_W) || beat_ready);
      a_empty_rule : assert (empty == (waiting_reg == '0));
      a_beat_offered : assert (beat_wait_reg <= 2'(BEAT_WAIT_MAX));

      // stream rules
      a_valid_held : assert (!held_reg || beat_valid);
      a_data_held : assert (!held_reg || beat_data == held_data_reg);
    end
  end

  // induction helpers on the packer's registers
  logic [BUFFER_BITS-1:0] buffer;

  assign buffer = u_pack.buffer_reg;

  always_comb begin
    if (started && rst_n) begin
      h_fill : assert (FILL_W'(u_pack.fill_reg) == waiting_reg);
      h_tail_zero : assert ((buffer & ({BUFFER_BITS{1'b1}} >> waiting_reg)) == '0);
      h_picked : assert (!watching_reg || buffer[BUFFER_BITS-1-ahead_reg] == value_reg);
    end
  end

  // reachability
  logic [1:0] codes_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) codes_reg <= '0;
    else if (take && codes_reg != 2'd3) codes_reg <= codes_reg + 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      c_full_stalled : cover (codes_reg >= 2'd2 && hold && !beat_ready);
      c_encoder_full : cover (&stage_valid_reg && hold && !beat_ready);
      c_picked_out : cover (picked_out && codes_reg >= 2'd2);
      c_take_with_beat : cover (take && transfer && waiting_reg > FILL_W'(BEAT_W));
      c_flush_beat : cover (flush && transfer && waiting_reg < FILL_W'(BEAT_W));
    end
  end

endmodule
