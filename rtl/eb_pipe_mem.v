`include "eb_defs.vh"

// Pipeline memory of the readout, holding the sample and result words of the
// last 128 crossings of every slice. Each slice has four sample and four
// result macros addressed by the low bits of the crossing index, and channel c
// lands in macro c/4, slot c%4, written with the bit mask as the channel
// passes. A read of one row of the four macros returns the 16 slots of a
// crossing. A ring of flip-flops beside the macros keeps the coefficient set
// and the input mode of each row, written with the sample word of channel 0.
module eb_pipe_mem #(
    parameter NUM_SLICES = 16
) (
    input wire clk,

    // Writes use the phase, the row bits of the index, the set, the mode and
    // the valid bit.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            `EB_TAG_W-1:0] tag_24,
    input wire [            `EB_TAG_W-1:0] tag_79,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [NUM_SLICES*`EB_LANE_W-1:0] sample_word,
    input wire [NUM_SLICES*`EB_LANE_W-1:0] result_word,

    input  wire [    NUM_SLICES-1:0] rd_sample_en,
    input  wire [    NUM_SLICES-1:0] rd_result_en,
    input  wire [               6:0] rd_row,
    output wire [NUM_SLICES*256-1:0] sample_row,
    output wire [NUM_SLICES*256-1:0] result_row,

    input  wire [          6:0] set_row,
    output wire [`EB_SET_W-1:0] set_entry,
    output wire                 mode_entry
);

  localparam MACROS = 4;
  localparam SLOT_W = 16;
  localparam MACRO_W = 64;
  localparam ROW_W = MACROS * MACRO_W;

  // write slot decode
  wire [`EB_PHASE_W-1:0] sample_phase = tag_24[`EB_TAG_PHASE];
  wire [`EB_PHASE_W-1:0] result_phase = tag_79[`EB_TAG_PHASE];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_INDEX_W-1:0] sample_index = tag_24[`EB_TAG_INDEX];
  wire [`EB_INDEX_W-1:0] result_index = tag_79[`EB_TAG_INDEX];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MACRO_W-1:0] sample_mask = {{(MACRO_W - SLOT_W) {1'b0}}, {SLOT_W{1'b1}}} << (SLOT_W * sample_phase[1:0]);
  wire [MACRO_W-1:0] result_mask = {{(MACRO_W - SLOT_W) {1'b0}}, {SLOT_W{1'b1}}} << (SLOT_W * result_phase[1:0]);

  genvar slice;
  genvar macro;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      wire [SLOT_W-1:0] sample_slot = sample_word[slice*SLOT_W+:SLOT_W];
      wire [SLOT_W-1:0] result_slot = result_word[slice*SLOT_W+:SLOT_W];

      for (macro = 0; macro < MACROS; macro = macro + 1) begin : g_macro
        localparam [1:0] MACRO_SELECT = macro;

        eb_ram_1r1w #(
            .DEPTH     (`EB_PIPE_DEPTH),
            .WIDTH     (MACRO_W),
            .ADDR_WIDTH(7)
        ) u_sample_ram (
            .clk    (clk),
            .wr_en  (tag_24[`EB_TAG_VALID] && (sample_phase[3:2] == MACRO_SELECT)),
            .wr_addr(sample_index[6:0]),
            .wr_data({MACROS{sample_slot}}),
            .wr_mask(sample_mask),
            .rd_en  (rd_sample_en[slice]),
            .rd_addr(rd_row),
            .rd_data(sample_row[slice*ROW_W+macro*MACRO_W+:MACRO_W])
        );

        eb_ram_1r1w #(
            .DEPTH     (`EB_PIPE_DEPTH),
            .WIDTH     (MACRO_W),
            .ADDR_WIDTH(7)
        ) u_result_ram (
            .clk    (clk),
            .wr_en  (tag_79[`EB_TAG_VALID] && (result_phase[3:2] == MACRO_SELECT)),
            .wr_addr(result_index[6:0]),
            .wr_data({MACROS{result_slot}}),
            .wr_mask(result_mask),
            .rd_en  (rd_result_en[slice]),
            .rd_addr(rd_row),
            .rd_data(result_row[slice*ROW_W+macro*MACRO_W+:MACRO_W])
        );
      end
    end
  endgenerate

  // set and mode ring
  reg [`EB_SET_W:0] ring[0:`EB_PIPE_DEPTH-1];
  reg [`EB_SET_W:0] entry_reg;

  always @(posedge clk) begin
    if (tag_24[`EB_TAG_VALID] && (sample_phase == {`EB_PHASE_W{1'b0}})) begin
      ring[sample_index[6:0]] <= {tag_24[`EB_TAG_OVERSAMPLED], tag_24[`EB_TAG_SET]};
    end
    entry_reg <= ring[set_row];
  end

  assign set_entry  = entry_reg[`EB_SET_W-1:0];
  assign mode_entry = entry_reg[`EB_SET_W];

endmodule
