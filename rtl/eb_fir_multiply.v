// Signed sample by signed coefficient product over two register stages.
// The coefficient is split as 32*high + low with the low half unsigned. The
// first stage forms the two half products and the second adds them.
`include "eb_defs.vh"

module eb_fir_multiply (
    input  wire                          clk,
    input  wire                          rst_n,
    input  wire [           `EB_D_W-1:0] sample,
    input  wire [        `EB_COEF_W-1:0] coefficient,
    output wire [`EB_D_W+`EB_COEF_W-1:0] product
);

  localparam D_W = `EB_D_W;
  localparam COEF_W = `EB_COEF_W;
  localparam LOW_W = COEF_W / 2;
  localparam HIGH_W = COEF_W - LOW_W;
  localparam HALF_W = D_W + HIGH_W;
  localparam PRODUCT_W = D_W + COEF_W;

  // operands extended to the half-product width
  wire signed [HALF_W-1:0] sample_wide = {{HIGH_W{sample[D_W-1]}}, sample};
  wire signed [HALF_W-1:0] low_wide = {{(HALF_W - LOW_W) {1'b0}}, coefficient[LOW_W-1:0]};
  wire signed [HALF_W-1:0] high_wide = {
    {(HALF_W - HIGH_W) {coefficient[COEF_W-1]}}, coefficient[COEF_W-1:LOW_W]
  };

  // half products
  reg signed [HALF_W-1:0] low_product_reg;
  reg signed [HALF_W-1:0] high_product_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      low_product_reg  <= {HALF_W{1'b0}};
      high_product_reg <= {HALF_W{1'b0}};
    end else begin
      low_product_reg  <= sample_wide * low_wide;
      high_product_reg <= sample_wide * high_wide;
    end
  end

  // combine
  reg signed [PRODUCT_W-1:0] product_reg;

  wire signed [PRODUCT_W-1:0] low_extended = {
    {(PRODUCT_W - HALF_W) {low_product_reg[HALF_W-1]}}, low_product_reg
  };
  wire signed [PRODUCT_W-1:0] high_shifted = {high_product_reg, {LOW_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) product_reg <= {PRODUCT_W{1'b0}};
    else product_reg <= high_shifted + low_extended;
  end

  assign product = product_reg;

endmodule
