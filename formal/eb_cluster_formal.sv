// Formal harness of eb_cluster: seeds and their slots against the seed rule
`include "eb_defs.vh"

module eb_cluster_formal #(
    parameter int NUM_SLICES = 8
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    input logic                                                     tag_start,
    input logic                                                     tag_cut,
    input logic                                                     tag_commit,
    input logic [                               `EB_SEED_THR_W-1:0] seed_threshold,
    input logic [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element
);

  localparam int ROWS = `EB_OBJECT_ROWS;
  localparam int COLUMNS = NUM_SLICES / 4;
  localparam int ELEMENTS = COLUMNS * ROWS;
  localparam int JET_W = `EB_JET_W;
  localparam int THR_W = `EB_SEED_THR_W;
  localparam int COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam int SLOT_W = `EB_OBJECT_W;
  localparam int SLOTS = `EB_OBJECT_SLOTS;
  localparam int STAGES = `EB_CLUSTER_STAGES;
  localparam logic [JET_W-1:0] JET_MAX = `EB_JET_MAX;
  localparam logic [`EB_PHASE_W-1:0] LAST_PHASE = `EB_PHASES - 1;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Legal tag_95 stream. The chain shows zero tags until the first tag made
  // after reset arrives; from then on the phase counts 0 to 14, and a BCR
  // may cut any crossing short. The commit bit holds for a crossing.
  logic tag_valid_reg;
  logic [`EB_PHASE_W-1:0] tag_phase_reg;
  logic tag_commit_reg;
  logic [`EB_TAG_W-1:0] tag_95;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg  <= 1'b0;
      tag_phase_reg  <= '0;
      tag_commit_reg <= 1'b0;
    end else if (!tag_valid_reg) begin
      tag_valid_reg  <= tag_start;
      tag_commit_reg <= tag_start && tag_commit;
    end else if (tag_phase_reg == LAST_PHASE || tag_cut) begin
      tag_phase_reg  <= '0;
      tag_commit_reg <= tag_commit;
    end else begin
      tag_phase_reg <= tag_phase_reg + 1'b1;
    end
  end

  always_comb begin
    tag_95 = '0;
    tag_95[`EB_TAG_PHASE] = tag_phase_reg;
    tag_95[`EB_TAG_COMMIT] = tag_commit_reg;
    tag_95[`EB_TAG_VALID] = tag_valid_reg;
    tag_95[`EB_TAG_SYNC] = tag_valid_reg;
  end

  wire commit_now = tag_valid_reg && tag_phase_reg == '0 && tag_commit_reg;

`ifdef EB_FORMAL_EVERY_COMMIT
  // Unbounded proof: one threshold for the whole trace, no reset after the
  // first cycle, and a BCR in every cycle, so that every cycle is phase 0 of
  // a commit crossing. The design's active threshold is then known a cycle
  // after any state, which lets the induction close in a few steps without
  // naming the design's registers.
  always_comb begin
    if (started) assume (rst_n && tag_start && tag_commit && tag_cut);
  end

  always_ff @(posedge clk) begin
    if (started) assume (seed_threshold == $past(seed_threshold));
  end
`else
  // Shadow writes are held off from T0(B) to T0(B) + 127, which at tag_95
  // is 95 cycles before to 32 cycles after the commit cycle. Values before
  // the trace count as old enough.
  logic [6:0] since_change_reg;
  logic [5:0] after_commit_reg;
  logic [THR_W-1:0] last_threshold_reg;

  always_ff @(posedge clk) begin
    last_threshold_reg <= seed_threshold;
    if (!started) since_change_reg <= 7'd95;
    else if (seed_threshold != last_threshold_reg) since_change_reg <= '0;
    else if (since_change_reg != 7'd95) since_change_reg <= since_change_reg + 1'b1;
    if (!started) after_commit_reg <= '0;
    else if (commit_now && rst_n) after_commit_reg <= 6'd32;
    else if (after_commit_reg != '0) after_commit_reg <= after_commit_reg - 1'b1;
  end

  always_comb begin
    if (started && after_commit_reg != '0) assume (seed_threshold == last_threshold_reg);
    if (started && commit_now) begin
      assume (since_change_reg == 7'd95 && seed_threshold == last_threshold_reg);
    end
  end
`endif


  wire [COLUMNS*COLUMN_W-1:0] object_column;

  eb_cluster #(
      .NUM_SLICES(NUM_SLICES)
  ) u_cluster (
      .clk           (clk),
      .rst_n         (rst_n),
      .tag_95        (tag_95),
      .seed_threshold(seed_threshold),
      .jet_element   (jet_element),
      .object_column (object_column)
  );

  // threshold in force for the input of every cycle
  logic [THR_W-1:0] active_threshold_reg;
  logic [THR_W-1:0] input_threshold;

  assign input_threshold = commit_now ? seed_threshold : active_threshold_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) active_threshold_reg <= `EB_SEED_THR_DEFAULT;
    else active_threshold_reg <= input_threshold;
  end

  // Elements from 0 to 15 or 4095, and a threshold from 0 to 14 or 4095.
  // This keeps 0, T, T + 1 and 4095 and many ties in every map, and keeps
  // the sums small. With full-range elements, and with elements of 0, T,
  // T + 1 and 4095 for a free T, the solver took minutes for each step that
  // checks the slots. The unit testbench takes the full range.
  always_comb begin
    if (started) begin
      assume (seed_threshold < `EB_SEED_THR_W'(15) || seed_threshold == `EB_SEED_THR_W'(JET_MAX));
      for (int k = 0; k < ELEMENTS; k++) begin
        assume (jet_element[k*JET_W+:JET_W] < JET_W'(16) || jet_element[k*JET_W+:JET_W] == JET_MAX);
      end
    end
  end

  // the input map and its threshold, delayed by the pipeline
  logic [ELEMENTS*JET_W-1:0] map_reg[STAGES];
  logic [THR_W-1:0] threshold_reg[STAGES];
  logic [2:0] clean_reg;

  always_ff @(posedge clk) begin
    map_reg[0] <= jet_element;
    threshold_reg[0] <= input_threshold;
    for (int stage = 1; stage < STAGES; stage++) begin
      map_reg[stage] <= map_reg[stage-1];
      threshold_reg[stage] <= threshold_reg[stage-1];
    end
    if (!rst_n) clean_reg <= '0;
    else if (clean_reg != 3'(STAGES)) clean_reg <= clean_reg + 1'b1;
  end

  // the output is checked when the pipeline holds no cycle of a reset
  wire checking = started && clean_reg == 3'(STAGES);

  wire [ELEMENTS*JET_W-1:0] map = map_reg[STAGES-1];
  wire [THR_W-1:0] threshold = threshold_reg[STAGES-1];

  function automatic logic [JET_W-1:0] value_at(int column, int row);
    if (column < 0 || column >= COLUMNS || row < 0 || row >= ROWS) return '0;
    return map[(ROWS*column+row)*JET_W+:JET_W];
  endfunction

  // seed rule, window and slot position of every element
  logic [ROWS-1:0] seed[COLUMNS];
  logic [ROWS-1:0] window_saturated[COLUMNS];
  logic [`EB_OBJECT_ET_W-1:0] window_sum[COLUMNS][ROWS];
  logic [3:0] rank[COLUMNS][ROWS];
  logic [3:0] seed_count[COLUMNS];

  always_comb begin
    for (int j = 0; j < COLUMNS; j++) begin
      seed_count[j] = '0;
      for (int r = 0; r < ROWS; r++) begin
        logic [JET_W-1:0] v;
        v = value_at(j, r);
        seed[j][r] = v > threshold;
        window_saturated[j][r] = 1'b0;
        window_sum[j][r] = '0;
        for (int dc = -1; dc <= 1; dc++) begin
          for (int dr = -1; dr <= 1; dr++) begin
            logic [JET_W-1:0] other;
            other = value_at(j + dc, r + dr);
            window_sum[j][r] = window_sum[j][r] + `EB_OBJECT_ET_W'(other);
            if (other == JET_MAX) window_saturated[j][r] = 1'b1;
            if (j + dc >= 0 && j + dc < COLUMNS && r + dr >= 0 && r + dr < ROWS) begin
              if (dc < 0 || (dc == 0 && dr < 0)) seed[j][r] &= v > other;
              else if (dc > 0 || dr > 0) seed[j][r] &= v >= other;
            end
          end
        end
        if (window_saturated[j][r]) window_sum[j][r] = `EB_OBJECT_ET_MAX;
        rank[j][r] = seed_count[j];
        seed_count[j] = seed_count[j] + 4'(seed[j][r]);
      end
    end
  end

  // what the design shows
  logic [3:0] shown_count[COLUMNS];
  logic [SLOT_W-1:0] shown_slot[COLUMNS][SLOTS];
  logic [ROWS-1:0] shown_rows[COLUMNS];

  always_comb begin
    for (int j = 0; j < COLUMNS; j++) begin
      shown_count[j] = object_column[j*COLUMN_W+SLOTS*SLOT_W+:4];
      shown_rows[j]  = '0;
      for (int i = 0; i < SLOTS; i++) begin
        shown_slot[j][i] = object_column[j*COLUMN_W+(SLOTS-1-i)*SLOT_W+:SLOT_W];
        if (i < int'(shown_count[j]) && shown_slot[j][i][`EB_OBJECT_ROW] < 4'(ROWS))
          shown_rows[j][shown_slot[j][i][`EB_OBJECT_ROW]] = 1'b1;
      end
    end
  end

  // neighbours among a column and the next one
  function automatic logic neighbours(logic [ROWS-1:0] left, logic [ROWS-1:0] right);
    return (left & (right | (right << 1) | (right >> 1))) != '0;
  endfunction

  // (a) no two neighbours are both seeds, in the rule and in the output
  for (genvar j = 0; j < COLUMNS; j++) begin : gen_column
    always_ff @(posedge clk) begin
      if (checking) begin
        a_rule_column_apart : assert ((seed[j] & (seed[j] >> 1)) == '0);
        a_shown_column_apart : assert ((shown_rows[j] & (shown_rows[j] >> 1)) == '0);
`ifndef EB_FORMAL_NO_COUNT
        // (b) the count is the number of seeds
        a_count : assert (shown_count[j] == seed_count[j]);
`endif
      end
    end

    if (j + 1 < COLUMNS) begin : gen_pair
      always_ff @(posedge clk) begin
        if (checking) begin
          a_rule_columns_apart : assert (!neighbours(seed[j], seed[j+1]));
          a_shown_columns_apart : assert (!neighbours(shown_rows[j], shown_rows[j+1]));
        end
      end
    end

    // (b) every seed sits in the slot of its rank with its row, saturation
    // and cluster ET, and the slots from the count on are zero
`ifndef EB_FORMAL_NO_SLOTS
    for (genvar r = 0; r < ROWS; r++) begin : gen_row
      always_ff @(posedge clk) begin
        if (checking) begin
          a_seed_slot :
          assert (!seed[j][r] || shown_slot[j][rank[j][r][2:0]] ==
              {4'(r), window_saturated[j][r], window_sum[j][r]});
        end
      end
    end
`endif

    for (genvar i = 0; i < SLOTS; i++) begin : gen_slot
      always_ff @(posedge clk) begin
        if (checking) begin
          a_unused_slot_zero : assert (i < int'(shown_count[j]) || shown_slot[j][i] == '0);
        end
      end
    end
  end

  // Induction helper: the tag generator and the reset counter hold only
  // states they can reach.
  always_ff @(posedge clk) begin
    if (started) begin
      h_generator :
      assert (tag_phase_reg <= LAST_PHASE && clean_reg <= 3'(STAGES) &&
          (tag_valid_reg || (tag_phase_reg == '0 && !tag_commit_reg)));
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (checking) begin
      c_full_column : cover (seed_count[0] == 4'd8);
      c_saturated_seed : cover (seed[0][7] && window_saturated[0][7]);
      c_both_columns : cover (seed_count[0] != '0 && seed_count[COLUMNS-1] != '0);
      c_plateau_across : cover (seed[0][3] && map[3*JET_W+:JET_W] == map[(ROWS+4)*JET_W+:JET_W]);
      c_new_threshold : cover (threshold != '0 && seed_count[0] != '0);
    end
  end

endmodule
