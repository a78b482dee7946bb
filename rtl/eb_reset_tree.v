// Reset tree. Every branch samples rst_n in two register stages of its own,
// and the second stage is the synchronous reset of one unit. ports_open is
// low in every cycle in which rst_n or either stage is low.
module eb_reset_tree #(
    parameter BRANCHES = 2
) (
    input  wire                clk,
    input  wire                rst_n,
    output wire [BRANCHES-1:0] branch_rst_n,
    output wire                ports_open
);

  wire first_stage1;

  genvar branch;
  generate
    for (branch = 0; branch < BRANCHES; branch = branch + 1) begin : gen_branch
      // The stages of all branches hold equal values, and synthesis would
      // join them into one register that drives every unit, so they are kept.
      (* keep *)reg stage1_reg;
      (* keep *)reg stage2_reg;

      always @(posedge clk) begin
        stage1_reg <= rst_n;
        stage2_reg <= stage1_reg;
      end

      if (branch == 0) begin : gen_first
        assign first_stage1 = stage1_reg;
      end
      assign branch_rst_n[branch] = stage2_reg;
    end
  endgenerate

  // port gate
  reg open_reg;

  // open_reg equals stage 1 AND stage 2 of every branch, but as a register of
  // its own it drives only the port gates. The gate from the rst_n port then
  // sits behind a small load, not behind a unit's reset net.
  always @(posedge clk) begin
    open_reg <= rst_n && first_stage1;
  end

  assign ports_open = rst_n && open_reg;

endmodule
