// Local-maximum seeding over the jet elements of a crossing, taken as a grid
// of NUM_SLICES/4 columns by 15 rows with row 0 at the top and column 0 at the
// left. One compare per pair of neighbours serves both elements, so two
// neighbours are never both seeds. Beside the seed test a separable 3x3 window
// sum gives the cluster ET, and each column steers its seeds into eight slots
// in row order, six register stages after jet_element.
`include "eb_defs.vh"

module eb_cluster #(
    parameter NUM_SLICES = 16
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // only the phase and the commit bit of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                    `EB_TAG_W-1:0] tag_95,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                               `EB_SEED_THR_W-1:0] seed_threshold,
    input  wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    output wire [             NUM_SLICES/4*`EB_OBJECT_COLUMN_W-1:0] object_column
);

  localparam JET_W = `EB_JET_W;
  localparam THR_W = `EB_SEED_THR_W;
  localparam ET_W = `EB_OBJECT_ET_W;
  localparam ROWS = `EB_OBJECT_ROWS;
  localparam COLUMNS = NUM_SLICES / 4;
  localparam ELEMENTS = COLUMNS * ROWS;
  localparam COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam COLUMN_SUM_W = JET_W + 2;
  localparam PADDED_ROWS = ROWS + 2;

  // forward pairs of an element, towards its higher neighbours
  localparam FORWARD = 4;
  localparam PAIR_SOUTH = 0;
  localparam PAIR_NORTHEAST = 1;
  localparam PAIR_EAST = 2;
  localparam PAIR_SOUTHEAST = 3;

  // active threshold
  // The commit of crossing B loads it at the end of T0(B)+95. Stage 2 reads it
  // while stage 1 holds crossing B, from T0(B)+96 to T0(B)+110, so every
  // cycle of B sees the new value and every cycle of B-1 the old one.
  wire commit = tag_95[`EB_TAG_COMMIT] && (tag_95[`EB_TAG_PHASE] == {`EB_PHASE_W{1'b0}});
  reg [THR_W-1:0] threshold_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_reg <= `EB_SEED_THR_DEFAULT;
    end else if (commit) begin
      threshold_reg <= seed_threshold;
    end
  end

  // stage 1: elements
  reg [ELEMENTS*JET_W-1:0] element_reg;

  always @(posedge clk) begin
    element_reg <= jet_element;
  end

  // Elements with a border of zeros above, below and to the east. Pairs only
  // look east, so no border is needed to the west.
  wire [(COLUMNS+1)*PADDED_ROWS*JET_W-1:0] grid;
  wire [COLUMNS*PADDED_ROWS-1:0] grid_full;

  genvar column, row;
  generate
    for (column = 0; column <= COLUMNS; column = column + 1) begin : gen_grid_column
      for (row = 0; row < PADDED_ROWS; row = row + 1) begin : gen_grid_row
        localparam PLACE = column * PADDED_ROWS + row;
        if (column == COLUMNS) begin : gen_east
          assign grid[PLACE*JET_W+:JET_W] = {JET_W{1'b0}};
        end else if (row == 0 || row == PADDED_ROWS - 1) begin : gen_border
          assign grid[PLACE*JET_W+:JET_W] = {JET_W{1'b0}};
          assign grid_full[PLACE] = 1'b0;
        end else begin : gen_inside
          wire [JET_W-1:0] value = element_reg[(column*ROWS+row-1)*JET_W+:JET_W];
          assign grid[PLACE*JET_W+:JET_W] = value;
          assign grid_full[PLACE] = (value == `EB_JET_MAX);
        end
      end
    end
  endgenerate

  // stage 2: pair compares, threshold, sums of three rows
  // A pair bit is set when the higher neighbour is strictly greater. Pairs
  // that leave the grid compare with zero and stay clear.
  wire [ELEMENTS*FORWARD-1:0] pair_higher;
  wire [ELEMENTS-1:0] above;
  wire [ELEMENTS*COLUMN_SUM_W-1:0] column_sum;
  wire [ELEMENTS-1:0] column_full;

  reg [ELEMENTS*FORWARD-1:0] pair_higher_reg;
  reg [ELEMENTS-1:0] above_reg;
  reg [ELEMENTS*COLUMN_SUM_W-1:0] column_sum_reg;
  reg [ELEMENTS-1:0] column_full_reg;

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : gen_pair_column
      for (row = 0; row < ROWS; row = row + 1) begin : gen_pair_row
        localparam ELEMENT = column * ROWS + row;
        localparam CENTRE = column * PADDED_ROWS + row + 1;
        localparam NORTH = CENTRE - 1;
        localparam SOUTH = CENTRE + 1;
        localparam EAST = CENTRE + PADDED_ROWS;
        wire [JET_W-1:0] value = grid[CENTRE*JET_W+:JET_W];
        wire [JET_W-1:0] value_north = grid[NORTH*JET_W+:JET_W];
        wire [JET_W-1:0] value_south = grid[SOUTH*JET_W+:JET_W];

        assign pair_higher[ELEMENT*FORWARD+PAIR_SOUTH] = (value_south > value);
        assign pair_higher[ELEMENT*FORWARD+PAIR_NORTHEAST] = (grid[(EAST-1)*JET_W+:JET_W] > value);
        assign pair_higher[ELEMENT*FORWARD+PAIR_EAST] = (grid[EAST*JET_W+:JET_W] > value);
        assign pair_higher[ELEMENT*FORWARD+PAIR_SOUTHEAST] = (grid[(EAST+1)*JET_W+:JET_W] > value);

        assign above[ELEMENT] = (value > threshold_reg);

        assign column_sum[ELEMENT*COLUMN_SUM_W+:COLUMN_SUM_W] =
            {2'b00, value_north} + {2'b00, value} + {2'b00, value_south};
        assign column_full[ELEMENT] = grid_full[NORTH] | grid_full[CENTRE] | grid_full[SOUTH];
      end
    end
  endgenerate

  always @(posedge clk) begin
    pair_higher_reg <= pair_higher;
    above_reg <= above;
    column_sum_reg <= column_sum;
    column_full_reg <= column_full;
  end

  // column sums with a zero column on either side
  localparam PADDED_COLUMNS = COLUMNS + 2;
  wire [PADDED_COLUMNS*ROWS*COLUMN_SUM_W-1:0] column_sum_padded;
  wire [PADDED_COLUMNS*ROWS-1:0] column_full_padded;

  assign column_sum_padded = {
    {ROWS * COLUMN_SUM_W{1'b0}}, column_sum_reg, {ROWS * COLUMN_SUM_W{1'b0}}
  };
  assign column_full_padded = {{ROWS{1'b0}}, column_full_reg, {ROWS{1'b0}}};

  // stage 3: seed test, sums of three columns
  wire [ELEMENTS-1:0] seed;
  wire [ELEMENTS*ET_W-1:0] window_sum;
  wire [ELEMENTS-1:0] window_full;

  reg [ELEMENTS-1:0] seed_reg;
  reg [ELEMENTS*ET_W-1:0] window_sum_reg;
  reg [ELEMENTS-1:0] window_full_reg;

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : gen_seed_column
      for (row = 0; row < ROWS; row = row + 1) begin : gen_seed_row
        localparam ELEMENT = column * ROWS + row;
        localparam WEST = ELEMENT - ROWS;
        localparam PADDED = ELEMENT + ROWS;
        wire beats_north;
        wire beats_northwest;
        wire beats_west;
        wire beats_southwest;
        wire holds_forward;

        // lower neighbours, strictly beaten
        if (row > 0) begin : gen_north
          assign beats_north = pair_higher_reg[(ELEMENT-1)*FORWARD+PAIR_SOUTH];
        end else begin : gen_north_edge
          assign beats_north = 1'b1;
        end

        if (column > 0 && row > 0) begin : gen_northwest
          assign beats_northwest = pair_higher_reg[(WEST-1)*FORWARD+PAIR_SOUTHEAST];
        end else begin : gen_northwest_edge
          assign beats_northwest = 1'b1;
        end

        if (column > 0) begin : gen_west
          assign beats_west = pair_higher_reg[WEST*FORWARD+PAIR_EAST];
        end else begin : gen_west_edge
          assign beats_west = 1'b1;
        end

        if (column > 0 && row < ROWS - 1) begin : gen_southwest
          assign beats_southwest = pair_higher_reg[(WEST+1)*FORWARD+PAIR_NORTHEAST];
        end else begin : gen_southwest_edge
          assign beats_southwest = 1'b1;
        end

        // higher neighbours, at least equalled
        assign holds_forward = ~|pair_higher_reg[ELEMENT*FORWARD+:FORWARD];

        assign seed[ELEMENT] = above_reg[ELEMENT] & beats_north & beats_northwest & beats_west &
            beats_southwest & holds_forward;

        assign window_sum[ELEMENT*ET_W+:ET_W] =
            {2'b00, column_sum_padded[(PADDED-ROWS)*COLUMN_SUM_W+:COLUMN_SUM_W]} +
            {2'b00, column_sum_padded[PADDED*COLUMN_SUM_W+:COLUMN_SUM_W]} +
            {2'b00, column_sum_padded[(PADDED+ROWS)*COLUMN_SUM_W+:COLUMN_SUM_W]};
        assign window_full[ELEMENT] = column_full_padded[PADDED-ROWS] |
            column_full_padded[PADDED] | column_full_padded[PADDED+ROWS];
      end
    end
  endgenerate

  always @(posedge clk) begin
    seed_reg <= seed;
    window_sum_reg <= window_sum;
    window_full_reg <= window_full;
  end

  // stages 4 and 5: slot steering per column
  wire [COLUMNS*COLUMN_W-1:0] steered;

  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : gen_column
      eb_cluster_column u_column (
          .clk        (clk),
          .seed       (seed_reg[column*ROWS+:ROWS]),
          .window_sum (window_sum_reg[column*ROWS*ET_W+:ROWS*ET_W]),
          .window_full(window_full_reg[column*ROWS+:ROWS]),
          .column     (steered[column*COLUMN_W+:COLUMN_W])
      );
    end
  endgenerate

  // stage 6: output register
  reg [COLUMNS*COLUMN_W-1:0] object_column_reg;

  always @(posedge clk) begin
    object_column_reg <= steered;
  end

  assign object_column = object_column_reg;

endmodule
