`include "eb_defs.vh"

// Bit packer of compressed records. Codes are appended to a buffer of one
// beat plus the longest record, most significant bit first, and leave from
// its top as 64-bit beats, and a flush sends the bits left over as a last
// beat padded with zeros. hold is a register that stops the encoder while
// more than a beat waits, or more than two when beat_room promises that the
// next beat will be taken, so a code and a beat can pass in the same cycle.
module eb_comp_pack (
    input wire clk,
    input wire rst_n,

    input  wire                         code_valid,
    input  wire [  `EB_COMP_CODE_W-1:0] code,
    input  wire [`EB_COMP_LENGTH_W-1:0] code_length,
    output wire                         hold,
    input  wire                         flush,

    output wire                  beat_valid,
    output wire [`EB_AXIS_W-1:0] beat_data,
    input  wire                  beat_ready,
    input  wire                  beat_room,

    output wire empty
);

  localparam BEAT_W = `EB_AXIS_W;
  localparam CODE_W = `EB_COMP_CODE_W;
  localparam LEN_W = `EB_COMP_LENGTH_W;
  localparam BUFFER_W = BEAT_W + CODE_W;
  localparam PLACE_W = 7;

  localparam [LEN_W-1:0] BEAT_BITS = BEAT_W;
  localparam [LEN_W-1:0] TWO_BEATS = 2 * BEAT_W;

  // bits behind the fill are always zero, which the flush beat relies on
  reg [BUFFER_W-1:0] buffer_reg;
  reg [LEN_W-1:0] fill_reg;
  reg hold_reg;

  wire full_beat = (fill_reg >= BEAT_BITS);
  wire last_beat = flush && (fill_reg != {LEN_W{1'b0}});
  wire send = full_beat || last_beat;
  wire pop = send && beat_ready;
  wire take = code_valid && !hold_reg;

  wire [LEN_W-1:0] fill_after = !pop ? fill_reg : full_beat ? fill_reg - BEAT_BITS : {LEN_W{1'b0}};
  wire [LEN_W-1:0] fill_next = fill_after + (take ? code_length : {LEN_W{1'b0}});

  // beat_room says that beat_ready will be high in the next cycle. Then hold
  // may stay low with up to two beats waiting, because the first of them is
  // sure to leave in the cycle that takes the next code.
  wire [LEN_W-1:0] hold_limit = beat_room ? TWO_BEATS : BEAT_BITS;

  // With hold low the fill after this cycle's beat is 64 or less, so the code
  // goes behind it and the buffer never passes 204 bits.
  wire [PLACE_W-1:0] place = fill_after[PLACE_W-1:0];
  wire [BUFFER_W-1:0] code_placed = {code, {BEAT_W{1'b0}}} >> place;
  wire [BUFFER_W-1:0] buffer_kept = pop ? (buffer_reg << BEAT_W) : buffer_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      buffer_reg <= {BUFFER_W{1'b0}};
      fill_reg   <= {LEN_W{1'b0}};
      hold_reg   <= 1'b0;
    end else begin
      buffer_reg <= take ? (buffer_kept | code_placed) : buffer_kept;
      fill_reg   <= fill_next;
      hold_reg   <= (fill_next > hold_limit);
    end
  end

  assign hold       = hold_reg;
  assign beat_valid = send;
  assign beat_data  = buffer_reg[BUFFER_W-1-:BEAT_W];
  assign empty      = (fill_reg == {LEN_W{1'b0}});

endmodule
