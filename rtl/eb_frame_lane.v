// One output lane. The word register loads the word of the next cycle, so the
// lane leaves straight from a register. At the header cycle the first payload
// word goes to the word register and the rest to a shift register, and the CRC
// register follows the words as they leave.
`include "eb_defs.vh"

module eb_frame_lane (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        frame_start,
    input  wire                        frame_start_next,
    input  wire                        frame_end_next,
    input  wire                        framing,
    input  wire                        frame_valid,
    input  wire [      `EB_LANE_W-1:0] header_word_next,
    input  wire [`EB_PAYLOAD_BITS-1:0] s_payload,
    output wire [      `EB_LANE_W-1:0] m_word
);

  localparam WORD_W = `EB_LANE_W;
  localparam PAYLOAD_BITS = `EB_PAYLOAD_BITS;
  localparam REST_BITS = PAYLOAD_BITS - WORD_W;

  reg [WORD_W-1:0] word_reg;
  reg [REST_BITS-1:0] payload_reg;
  reg [WORD_W-1:0] crc_reg;
  reg [WORD_W-1:0] word_next;
  wire [WORD_W-1:0] crc_next;

  // A frame that is not valid still ships, with a zero payload and its CRC.
  wire [PAYLOAD_BITS-1:0] payload = frame_valid ? s_payload : {PAYLOAD_BITS{1'b0}};

  eb_crc16_step u_crc (
      .crc     (crc_reg),
      .word    (word_reg),
      .crc_next(crc_next)
  );

  // Until the first header after reset the lane stays zero, so no word of the
  // frame that the reset cut short leaves.
  always @(*) begin
    if (frame_start_next) begin
      word_next = header_word_next;
    end else if (!framing) begin
      word_next = {WORD_W{1'b0}};
    end else if (frame_end_next) begin
      word_next = crc_next;
    end else if (frame_start) begin
      word_next = payload[PAYLOAD_BITS-1-:WORD_W];
    end else begin
      word_next = payload_reg[REST_BITS-1-:WORD_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {WORD_W{1'b0}};
    end else begin
      word_reg <= word_next;
    end
  end

  // crc_reg holds the CRC of the words that left before this cycle
  always @(posedge clk) begin
    if (frame_start) begin
      payload_reg <= payload[REST_BITS-1:0];
    end else begin
      payload_reg <= {payload_reg[REST_BITS-WORD_W-1:0], {WORD_W{1'b0}}};
    end
    crc_reg <= frame_start_next ? `EB_CRC_INIT : crc_next;
  end

  assign m_word = word_reg;

endmodule
