// Seeds, object slots and active threshold of eb_cluster
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_cluster_checker #(
    parameter int NUM_SLICES = 16
) (
    input logic                                        clk,
    input logic                                        unit_rst_n,
    input logic                                        ports_open,
    input logic [                     `EB_PHASE_W-1:0] tag_phase,
    input logic                                        tag_commit,
    input logic [                  `EB_SEED_THR_W-1:0] seed_threshold,
    input logic [                  `EB_SEED_THR_W-1:0] threshold,
    // stage 3, element k in bit k
    input logic [    NUM_SLICES/4*`EB_OBJECT_ROWS-1:0] seed,
    // stage 6
    input logic [NUM_SLICES/4*`EB_OBJECT_COLUMN_W-1:0] object_column
);

  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int ROWS = `EB_OBJECT_ROWS;
  localparam int COLUMNS = NUM_SLICES / 4;
  localparam int SLOTS = `EB_OBJECT_SLOTS;
  localparam int OBJECT_W = `EB_OBJECT_W;
  localparam int COLUMN_W = `EB_OBJECT_COLUMN_W;
  // from the seed register to the output register
  localparam int SEED_TO_OUTPUT = `EB_CLUSTER_STAGES - 3;

  // Seeds of a column leave SEED_TO_OUTPUT cycles later. The data registers
  // are not reset, so the slots are compared only once the checker has seen
  // the seeds that fill them.
  logic [ROWS-1:0] seed_delay[COLUMNS][SEED_TO_OUTPUT];
  logic [SEED_TO_OUTPUT-1:0] filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else begin
      filled <= {filled[SEED_TO_OUTPUT-2:0], 1'b1};
    end
    for (int column = 0; column < COLUMNS; column++) begin
      seed_delay[column][0] <= seed[column*ROWS+:ROWS];
      for (int i = 1; i < SEED_TO_OUTPUT; i++) seed_delay[column][i] <= seed_delay[column][i-1];
    end
  end

  wire slots_known = filled[SEED_TO_OUTPUT-1];

  // first element that is a seed next to another seed, -1 if none
  function automatic int neighbour_seeds(logic [COLUMNS*ROWS-1:0] seeds);
    for (int column = 0; column < COLUMNS; column++) begin
      for (int row = 0; row < ROWS; row++) begin
        if (seeds[column*ROWS+row]) begin
          for (int other_column = column - 1; other_column <= column + 1; other_column++) begin
            for (int other_row = row - 1; other_row <= row + 1; other_row++) begin
              if (other_column >= 0 && other_column < COLUMNS && other_row >= 0 &&
                  other_row < ROWS && (other_column != column || other_row != row) &&
                  seeds[other_column*ROWS+other_row]) begin
                return column * ROWS + row;
              end
            end
          end
        end
      end
    end
    return -1;
  endfunction

  // row of the seed that slot i must hold, -1 past the last seed
  function automatic int seed_row(logic [ROWS-1:0] seeds, int slot);
    int found = 0;
    for (int row = 0; row < ROWS; row++) begin
      if (seeds[row]) begin
        if (found == slot) return row;
        found++;
      end
    end
    return -1;
  endfunction

  // neighbours
  int neighbour;

  assign neighbour = neighbour_seeds(seed);

  a_seed_neighbours :
  assert property (@(posedge clk) neighbour == -1)
  else $error("eb_cluster: element %0d is a seed next to another seed (seeds %h)", neighbour, seed);

  // slots of every column
  for (genvar column = 0; column < COLUMNS; column++) begin : g_column
    wire [COLUMN_W-1:0] word = object_column[column*COLUMN_W+:COLUMN_W];
    wire [ROWS-1:0] seeds = seed_delay[column][SEED_TO_OUTPUT-1];
    int count;
    int seed_count;

    assign count = int'(word[`EB_OBJECT_COUNT]);
    assign seed_count = $countones(seeds);

    a_slot_count :
    assert property (@(posedge clk) slots_known |-> count == seed_count)
    else
      $error(
          "eb_cluster: column %0d counts %0d objects for %0d seeds (%b)",
          column,
          count,
          seed_count,
          seeds
      );

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      wire [OBJECT_W-1:0] object = word[(SLOTS-1-slot)*OBJECT_W+:OBJECT_W];
      int expected_row;

      assign expected_row = seed_row(seeds, slot);

      // Together with the count, this puts every seed in exactly one slot.
      a_slot_row :
      assert property (@(posedge clk) (slots_known && slot < count) |->
          expected_row == int'(object[`EB_OBJECT_ROW]))
      else
        $error(
            "eb_cluster: column %0d slot %0d holds row %0d, the seeds (%b) put row %0d there",
            column,
            slot,
            object[`EB_OBJECT_ROW],
            seeds,
            expected_row
        );

      a_slot_unused_zero :
      assert property (@(posedge clk) (slots_known && slot >= count) |-> object == '0)
      else
        $error(
            "eb_cluster: column %0d slot %0d is %h beyond the count %0d",
            column,
            slot,
            object,
            count
        );

      a_slot_saturation :
      assert property (@(posedge clk) (slots_known && object[`EB_OBJECT_SAT]) |->
          object[`EB_OBJECT_ET] == `EB_OBJECT_ET_MAX)
      else
        $error(
            "eb_cluster: column %0d slot %0d saturated with cluster ET %0d",
            column,
            slot,
            object[`EB_OBJECT_ET]
        );
    end
  end

  // active threshold
  wire commit = tag_commit && tag_phase == '0;
  logic [`EB_SEED_THR_W-1:0] shadow_before;
  logic [`EB_SEED_THR_W-1:0] threshold_before;

  always_ff @(posedge clk) begin
    shadow_before <= seed_threshold;
    threshold_before <= threshold;
  end

  a_threshold_reset :
  assert property (@(posedge clk) disable iff (1'b0) !unit_rst_n |=>
      threshold == `EB_SEED_THR_DEFAULT)
  else $error("eb_cluster: active threshold %0d after a reset cycle", threshold);

  a_threshold_load :
  assert property (@(posedge clk) commit |=> threshold == shadow_before)
  else
    $error(
        "eb_cluster: active threshold %0d after the commit, the shadow was %0d",
        threshold,
        shadow_before
    );

  a_threshold_hold :
  assert property (@(posedge clk) !commit |=> threshold == threshold_before)
  else
    $error(
        "eb_cluster: active threshold went from %0d to %0d without a commit",
        threshold_before,
        threshold
    );

endmodule

bind eb_cluster eb_cluster_checker #(
    .NUM_SLICES(NUM_SLICES)
) u_cluster_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .tag_phase     (tag_95[`EB_TAG_PHASE]),
    .tag_commit    (tag_95[`EB_TAG_COMMIT]),
    .seed_threshold(seed_threshold),
    .threshold     (threshold_reg),
    .seed          (seed_reg),
    .object_column (object_column)
);
