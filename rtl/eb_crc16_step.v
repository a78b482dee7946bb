// CRC update over one data word, MSB first, with no reflection and no final
// inversion. The defaults give CRC-16 with polynomial 0x1021 over 16-bit words.
module eb_crc16_step #(
    parameter                 CRC_WIDTH  = 16,
    parameter                 WORD_WIDTH = 16,
    parameter [CRC_WIDTH-1:0] POLYNOMIAL = 16'h1021
) (
    input  wire [ CRC_WIDTH-1:0] crc,
    input  wire [WORD_WIDTH-1:0] word,
    output reg  [ CRC_WIDTH-1:0] crc_next
);

  integer bit_index;
  reg     feedback;

  always @(*) begin
    crc_next = crc;
    for (bit_index = WORD_WIDTH - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      feedback = crc_next[CRC_WIDTH-1] ^ word[bit_index];
      crc_next = {crc_next[CRC_WIDTH-2:0], 1'b0} ^ (POLYNOMIAL & {CRC_WIDTH{feedback}});
    end
  end

endmodule
