// Slot steering of one column of the cluster grid. Stage 4 counts the seeds in
// every row and the rows above it with a parallel prefix, and stage 5 puts the
// seed whose inclusive count is i+1 into slot i, so the slots follow row order
// and the slots from the object count on stay zero.
`include "eb_defs.vh"

module eb_cluster_column (
    input  wire                                       clk,
    input  wire [                `EB_OBJECT_ROWS-1:0] seed,
    input  wire [`EB_OBJECT_ROWS*`EB_OBJECT_ET_W-1:0] window_sum,
    input  wire [                `EB_OBJECT_ROWS-1:0] window_full,
    output wire [            `EB_OBJECT_COLUMN_W-1:0] column
);

  localparam ROWS = `EB_OBJECT_ROWS;
  localparam ROW_W = `EB_OBJECT_ROW_W;
  localparam ET_W = `EB_OBJECT_ET_W;
  localparam SLOTS = `EB_OBJECT_SLOTS;
  localparam COUNT_W = `EB_OBJECT_COUNT_W;
  localparam OBJECT_W = `EB_OBJECT_W;
  localparam COLUMN_W = `EB_OBJECT_COLUMN_W;
  // object without its row, which the slot select adds as a constant
  localparam BODY_W = ET_W + 1;
  localparam LEVELS = $clog2(ROWS);

  // inclusive prefix counts, one level per doubling of the span
  wire [(LEVELS+1)*ROWS*COUNT_W-1:0] prefix;

  genvar level, row;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_prefix_first
      assign prefix[row*COUNT_W+:COUNT_W] = {{(COUNT_W - 1) {1'b0}}, seed[row]};
    end

    for (level = 0; level < LEVELS; level = level + 1) begin : gen_prefix_level
      localparam SPAN = 1 << level;
      localparam BASE = level * ROWS;
      for (row = 0; row < ROWS; row = row + 1) begin : gen_prefix_row
        wire [COUNT_W-1:0] own = prefix[(BASE+row)*COUNT_W+:COUNT_W];
        if (row >= SPAN) begin : gen_add
          assign prefix[(BASE+ROWS+row)*COUNT_W+:COUNT_W] =
              own + prefix[(BASE+row-SPAN)*COUNT_W+:COUNT_W];
        end else begin : gen_keep
          assign prefix[(BASE+ROWS+row)*COUNT_W+:COUNT_W] = own;
        end
      end
    end
  endgenerate

  // objects of every row
  wire [ROWS*BODY_W-1:0] body;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_body
      wire [ET_W-1:0] sum = window_sum[row*ET_W+:ET_W];
      wire full = window_full[row];
      assign body[row*BODY_W+:BODY_W] = {full, full ? `EB_OBJECT_ET_MAX : sum};
    end
  endgenerate

  // stage 4: counts and objects
  reg [ROWS-1:0] seed_reg;
  reg [ROWS*COUNT_W-1:0] count_reg;
  reg [ROWS*BODY_W-1:0] body_reg;

  always @(posedge clk) begin
    seed_reg  <= seed;
    count_reg <= prefix[LEVELS*ROWS*COUNT_W+:ROWS*COUNT_W];
    body_reg  <= body;
  end

  // stage 5: one-hot slot select
  // Every object bit is gathered across the rows, so each slot bit is an
  // AND-OR over the rows whose inclusive count picks that slot.
  wire [OBJECT_W*ROWS-1:0] object_bit;
  wire [COLUMN_W-1:0] column_next;
  reg [COLUMN_W-1:0] column_reg;

  genvar bit_index, slot;
  generate
    for (row = 0; row < ROWS; row = row + 1) begin : gen_object
      localparam [ROW_W-1:0] ROW = row;
      wire [OBJECT_W-1:0] object = {ROW, body_reg[row*BODY_W+:BODY_W]};
      for (bit_index = 0; bit_index < OBJECT_W; bit_index = bit_index + 1) begin : gen_bit
        assign object_bit[bit_index*ROWS+row] = object[bit_index];
      end
    end

    // Slot i can only take a row from i on, because i seeds lie above it.
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin : gen_slot
      localparam [COUNT_W-1:0] SLOT_COUNT = slot + 1;
      wire [ROWS-1:0] hit;
      for (row = 0; row < ROWS; row = row + 1) begin : gen_hit
        if (row >= slot) begin : gen_reach
          assign hit[row] = seed_reg[row] && (count_reg[row*COUNT_W+:COUNT_W] == SLOT_COUNT);
        end else begin : gen_out_of_reach
          assign hit[row] = 1'b0;
        end
      end
      for (bit_index = 0; bit_index < OBJECT_W; bit_index = bit_index + 1) begin : gen_bit
        assign column_next[(SLOTS-1-slot)*OBJECT_W+bit_index] =
            |(hit & object_bit[bit_index*ROWS+:ROWS]);
      end
    end
  endgenerate

  assign column_next[`EB_OBJECT_COUNT] = count_reg[(ROWS-1)*COUNT_W+:COUNT_W];

  always @(posedge clk) begin
    column_reg <= column_next;
  end

  assign column = column_reg;

endmodule
