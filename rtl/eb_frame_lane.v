// One output lane. The payload register loads at the header cycle and shifts
// one word per cycle, and the CRC register follows the words as they leave.
`include "eb_defs.vh"

module eb_frame_lane (
    input  wire                        clk,
    input  wire                        frame_start,
    input  wire                        frame_end,
    input  wire                        frame_valid,
    input  wire [      `EB_LANE_W-1:0] header_word,
    input  wire [      `EB_LANE_W-1:0] header_crc,
    input  wire [`EB_PAYLOAD_BITS-1:0] s_payload,
    output wire [      `EB_LANE_W-1:0] m_word
);

  localparam WORD_W = `EB_LANE_W;
  localparam PAYLOAD_BITS = `EB_PAYLOAD_BITS;

  reg [PAYLOAD_BITS-1:0] payload_reg;
  reg [WORD_W-1:0] crc_reg;
  wire [WORD_W-1:0] payload_word = payload_reg[PAYLOAD_BITS-1-:WORD_W];
  wire [WORD_W-1:0] crc_next;

  eb_crc16_step u_crc (
      .crc     (crc_reg),
      .word    (payload_word),
      .crc_next(crc_next)
  );

  // A frame that is not valid still ships, with a zero payload and its CRC.
  always @(posedge clk) begin
    if (frame_start) begin
      payload_reg <= frame_valid ? s_payload : {PAYLOAD_BITS{1'b0}};
      crc_reg <= header_crc;
    end else begin
      payload_reg <= {payload_reg[PAYLOAD_BITS-WORD_W-1:0], {WORD_W{1'b0}}};
      crc_reg <= crc_next;
    end
  end

  assign m_word = frame_start ? header_word : (frame_end ? crc_reg : payload_word);

endmodule
