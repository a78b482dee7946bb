// Shared delay line of the timing tag, one tap per cycle of offset
`include "eb_defs.vh"

module eb_tag_chain #(
    parameter DEPTH = 128
) (
    input  wire                           clk,
    input  wire                           rst_n,
    input  wire [          `EB_TAG_W-1:0] tag_in,
    output wire [(DEPTH+1)*`EB_TAG_W-1:0] tag_taps
);

  reg [DEPTH*`EB_TAG_W-1:0] stage_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {(DEPTH * `EB_TAG_W) {1'b0}};
    end else begin
      stage_reg <= {stage_reg[(DEPTH-1)*`EB_TAG_W-1:0], tag_in};
    end
  end

  assign tag_taps = {stage_reg, tag_in};

endmodule
