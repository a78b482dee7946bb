// Reset tree. Every branch samples rst_n in a stage-1 register of its own,
// and its stage-2 registers sample stage 1 and are the synchronous resets of
// its unit. A slice branch has one stage-2 register per slice unit, every
// other branch one. ports_open is low in every cycle in which rst_n or either
// stage is low.
`include "eb_defs.vh"

module eb_reset_tree #(
    parameter SLICES = 16,
    parameter UNITS  = 6
) (
    input  wire                               clk,
    input  wire                               rst_n,
    output wire [SLICES*`EB_SLICE_RESETS-1:0] slice_rst_n,
    output wire [                  UNITS-1:0] unit_rst_n,
    output wire                               ports_open
);

  localparam PARTS = `EB_SLICE_RESETS;

  wire first_stage1;

  // The stages of all branches hold equal values, and synthesis would join
  // them into one register that drives every unit, so they are kept.
  genvar slice, part, unit;
  generate
    for (slice = 0; slice < SLICES; slice = slice + 1) begin : gen_slice
      (* keep *) reg stage1_reg;

      always @(posedge clk) begin
        stage1_reg <= rst_n;
      end

      for (part = 0; part < PARTS; part = part + 1) begin : gen_part
        (* keep *) reg stage2_reg;

        always @(posedge clk) begin
          stage2_reg <= stage1_reg;
        end

        assign slice_rst_n[slice*PARTS+part] = stage2_reg;
      end
    end

    for (unit = 0; unit < UNITS; unit = unit + 1) begin : gen_unit
      (* keep *)reg stage1_reg;
      (* keep *)reg stage2_reg;

      always @(posedge clk) begin
        stage1_reg <= rst_n;
        stage2_reg <= stage1_reg;
      end

      if (unit == 0) begin : gen_first
        assign first_stage1 = stage1_reg;
      end
      assign unit_rst_n[unit] = stage2_reg;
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
