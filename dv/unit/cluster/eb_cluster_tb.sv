// Unit test of eb_cluster against objects built from the specification
`include "eb_defs.vh"

// Testbench integers carry bit fields, so many of their bits are never read.
/* verilator lint_off UNUSEDSIGNAL */
module eb_cluster_tb #(
    parameter int NUM_SLICES = 16
);

  localparam int PHASES = `EB_PHASES;
  localparam int ROWS = `EB_OBJECT_ROWS;
  localparam int COLUMNS = NUM_SLICES / 4;
  localparam int ELEMENTS = COLUMNS * ROWS;
  localparam int JET_W = `EB_JET_W;
  localparam int JET_MAX = 4095;
  localparam int TAG_W = `EB_TAG_W;
  localparam int COLUMN_W = `EB_OBJECT_COLUMN_W;
  localparam int SLOT_W = `EB_OBJECT_W;
  localparam int SLOTS = `EB_OBJECT_SLOTS;
  localparam int STAGES = `EB_CLUSTER_STAGES;
  localparam int TAG_DELAY = `EB_OFF_CLUSTER_IN;
  localparam int HISTORY = 8;
  localparam int MAX_REPORTS = 30;

  // close to the largest unsaturated cluster ET: nine elements, or three
  // in the one-column grid
  localparam int LARGE_ET = (COLUMNS > 1) ? 30000 : 12000;

  // Shadow writes are held off from T0(B) to T0(B) + 127. We keep two
  // cycles more.
  localparam int HOLDOFF = 130;

  typedef logic [ELEMENTS*JET_W-1:0] map_t;
  typedef logic [COLUMNS*COLUMN_W-1:0] objects_t;

  // design under test
  logic clk;
  logic rst_n;
  logic [TAG_W-1:0] tag_95;
  logic [`EB_SEED_THR_W-1:0] seed_threshold;
  map_t jet_element;
  objects_t object_column;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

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

  // map access, zero outside the grid
  function automatic int value_at(map_t map, int column, int row);
    /*verilator no_inline_task*/
    if (column < 0 || column >= COLUMNS || row < 0 || row >= ROWS) return 0;
    return int'(map[(ROWS*column+row)*JET_W+:JET_W]);
  endfunction

  function automatic map_t with_value(map_t map, int column, int row, int value);
    /*verilator no_inline_task*/
    if (column < 0 || column >= COLUMNS || row < 0 || row >= ROWS) return map;
    map[(ROWS*column+row)*JET_W+:JET_W] = JET_W'(value);
    return map;
  endfunction

  // seed rule
  function automatic logic is_seed(map_t map, int threshold, int column, int row);
    /*verilator no_inline_task*/
    int value;
    int element;
    value   = value_at(map, column, row);
    element = ROWS * column + row;
    if (value <= threshold) return 1'b0;
    for (int dc = -1; dc <= 1; dc++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        int c;
        int r;
        int other;
        c = column + dc;
        r = row + dr;
        if ((dc == 0 && dr == 0) || c < 0 || c >= COLUMNS || r < 0 || r >= ROWS) continue;
        other = value_at(map, c, r);
        if (ROWS * c + r < element) begin
          if (!(value > other)) return 1'b0;
        end else begin
          if (!(value >= other)) return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // 3x3 window: {saturated, cluster ET}
  function automatic logic [16:0] window_of(map_t map, int column, int row);
    /*verilator no_inline_task*/
    int   sum;
    logic saturated;
    sum = 0;
    saturated = 1'b0;
    for (int dc = -1; dc <= 1; dc++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        int v;
        v = value_at(map, column + dc, row + dr);
        sum += v;
        if (v == JET_MAX) saturated = 1'b1;
      end
    end
    if (saturated) return {1'b1, 16'hFFFF};
    return {1'b0, 16'(sum)};
  endfunction

  // expected object columns
  int reference_overflow;

  function automatic objects_t reference(map_t map, int threshold);
    /*verilator no_inline_task*/
    objects_t objects;
    objects = '0;
    for (int j = 0; j < COLUMNS; j++) begin
      logic [COLUMN_W-1:0] column;
      int count;
      column = '0;
      count  = 0;
      for (int r = 0; r < ROWS; r++) begin
        if (is_seed(map, threshold, j, r)) begin
          if (count < SLOTS) begin
            column[COLUMN_W-`EB_OBJECT_COUNT_W-1-SLOT_W*count-:SLOT_W] = {
              4'(r), window_of(map, j, r)
            };
          end
          count++;
        end
      end
      column[`EB_OBJECT_COUNT] = 4'(count);
      objects[j*COLUMN_W+:COLUMN_W] = column;
    end
    return objects;
  endfunction

  // printing
  function automatic string column_text(logic [COLUMN_W-1:0] column);
    /*verilator no_inline_task*/
    string text;
    int count;
    count = int'(column[`EB_OBJECT_COUNT]);
    text  = $sformatf("count %0d", count);
    for (int i = 0; i < SLOTS; i++) begin
      logic [SLOT_W-1:0] slot;
      slot = column[COLUMN_W-`EB_OBJECT_COUNT_W-1-SLOT_W*i-:SLOT_W];
      if (i < count || slot != '0)
        text = {
          text,
          $sformatf(
              " [%0d: row %0d%s et %0d]",
              i,
              slot[`EB_OBJECT_ROW],
              slot[`EB_OBJECT_SAT] ? " sat" : "",
              slot[`EB_OBJECT_ET]
          )
        };
    end
    return text;
  endfunction

  function automatic string map_text(map_t map, int column);
    /*verilator no_inline_task*/
    string text;
    text = "";
    for (int c = column - 1; c <= column + 1; c++) begin
      if (c < 0 || c >= COLUMNS) continue;
      text = {text, $sformatf("\n      column %0d:", c)};
      for (int r = 0; r < ROWS; r++) text = {text, $sformatf(" %0d", value_at(map, c, r))};
    end
    return text;
  endfunction

  // object lane payload of a column with zero flags
  function automatic logic [15:0] payload_word(logic [COLUMN_W-1:0] column, int word);
    /*verilator no_inline_task*/
    logic [`EB_PAYLOAD_BITS-1:0] payload;
    payload = {column, 32'b0, 4'b0};
    return payload[`EB_PAYLOAD_BITS-16*(word-1)-1-:16];
  endfunction

  // stimulus state, advanced once per cycle by step()
  longint cycle;
  logic armed;
  longint last_reset_cycle;
  int reset_left;

  logic [`EB_PHASE_W-1:0] phase_reg;
  logic [`EB_INDEX_W-1:0] index_reg;
  logic commit_crossing_reg;
  logic commit_all_phases_reg;
  logic [TAG_W-1:0] chain[TAG_DELAY];

  int holdoff;
  logic random_shadow;
  logic random_commits;
  int commit_value;
  logic commit_request;
  logic commit_shadow_set;
  int commits_done;
  int shadow;
  int active_threshold;

  // crossings planned at tag_0 and framed at tag_95
  typedef struct packed {
    map_t map;
    logic [15:0] label;
  } plan_t;

  plan_t plans[$];
  plan_t directed[$];

  // random map kinds
  typedef enum int {
    MAP_ZERO,
    MAP_FULL,
    MAP_SMALL,
    MAP_EDGE_VALUES,
    MAP_LOW,
    MAP_SPARSE,
    MAP_PLATEAU
  } map_kind_t;

  map_kind_t map_kind;
  logic free_running;

  // labels of the cases
  string labels[$];
  int label_now;

  function automatic int label_of(string name);
    foreach (labels[i]) if (labels[i] == name) return i;
    labels.push_back(name);
    return labels.size() - 1;
  endfunction

  // the input of every cycle and its expected objects
  map_t current_map;
  int current_label;
  int current_item;
  int items;
  logic expected_stale;
  objects_t expected_now;
  int expected_threshold;

  map_t history_map[HISTORY];
  int history_threshold[HISTORY];
  objects_t history_expected[HISTORY];
  int history_item[HISTORY];
  int history_label[HISTORY];
  int history_phase[HISTORY];

  // results per item (one held crossing, or one cycle when free running)
  int item_checks[int];
  bit item_failed[int];
  int mismatch_cycles;
  int reports;

  // coverage of the reference
  int count_objects;
  int count_saturated;
  int count_full_columns;
  int count_full_maps;
  int count_tie_seeds;
  int count_at_threshold;
  int count_above_threshold;
  int count_edge_seeds;
  int count_corner_seeds;
  int count_large_et;
  int count_after_reset_low;
  int count_off_maps;
  int count_commits;
  int count_free_items;
  int low_limit;

  // threshold that the random maps are drawn around
  int map_threshold;

  typedef struct packed {
    logic [15:0] objects;
    logic [15:0] saturated;
    logic [15:0] full_columns;
    logic [15:0] full_maps;
    logic [15:0] tie_seeds;
    logic [15:0] at_threshold;
    logic [15:0] above_threshold;
    logic [15:0] edge_seeds;
    logic [15:0] corner_seeds;
    logic [15:0] large_et;
    logic [15:0] low_seeds;
    logic [15:0] off_maps;
    logic [15:0] overflow;
  } coverage_t;

  function automatic coverage_t coverage_of(map_t map, int threshold, objects_t objects,
                                            int low_limit);
    /*verilator no_inline_task*/
    coverage_t counts;
    int seeds;
    counts = '0;
    seeds  = 0;
    for (int j = 0; j < COLUMNS; j++) begin
      logic [COLUMN_W-1:0] column;
      column = objects[j*COLUMN_W+:COLUMN_W];
      seeds += int'(column[`EB_OBJECT_COUNT]);
      if (column[`EB_OBJECT_COUNT] == 4'(SLOTS)) counts.full_columns++;
      if (column[`EB_OBJECT_COUNT] > 4'(SLOTS)) counts.overflow++;
      for (int r = 0; r < ROWS; r++) begin
        int v;
        v = value_at(map, j, r);
        if (is_seed(map, threshold, j, r)) begin
          logic [16:0] window;
          logic tie;
          window = window_of(map, j, r);
          counts.objects++;
          if (window[16]) counts.saturated++;
          if (!window[16] && int'(window[15:0]) > LARGE_ET) counts.large_et++;
          if (v == threshold + 1) counts.above_threshold++;
          if (v <= low_limit) counts.low_seeds++;
          if (j == 0 || j == COLUMNS - 1 || r == 0 || r == ROWS - 1) counts.edge_seeds++;
          if ((j == 0 || j == COLUMNS - 1) && (r == 0 || r == ROWS - 1)) counts.corner_seeds++;
          tie = 1'b0;
          for (int dc = -1; dc <= 1; dc++)
          for (int dr = -1; dr <= 1; dr++)
          if (!(dc == 0 && dr == 0) && j + dc >= 0 && j + dc < COLUMNS && r + dr >= 0 &&
              r + dr < ROWS && value_at(
                  map, j + dc, r + dr
              ) == v)
            tie = 1'b1;
          if (tie) counts.tie_seeds++;
        end else if (v == threshold && v > 0 && is_seed(map, threshold - 1, j, r)) begin
          counts.at_threshold++;
        end
      end
    end
    if (seeds == 2 * SLOTS || (COLUMNS == 1 && seeds == SLOTS)) counts.full_maps++;
    if (threshold >= JET_MAX) counts.off_maps++;
    return counts;
  endfunction

  task automatic note_coverage(map_t map, int threshold, objects_t objects);
    coverage_t counts;
    counts = coverage_of(map, threshold, objects, low_limit);
    count_objects += int'(counts.objects);
    count_saturated += int'(counts.saturated);
    count_full_columns += int'(counts.full_columns);
    count_full_maps += int'(counts.full_maps);
    count_tie_seeds += int'(counts.tie_seeds);
    count_at_threshold += int'(counts.at_threshold);
    count_above_threshold += int'(counts.above_threshold);
    count_edge_seeds += int'(counts.edge_seeds);
    count_corner_seeds += int'(counts.corner_seeds);
    count_large_et += int'(counts.large_et);
    count_after_reset_low += int'(counts.low_seeds);
    count_off_maps += int'(counts.off_maps);
    reference_overflow += int'(counts.overflow);
  endtask

  // random values
  function automatic int pick(int low, int high);
    if (high <= low) return low;
    return low + int'($urandom % (high - low + 1));
  endfunction

  function automatic int clip(int value);
    if (value < 0) return 0;
    if (value > JET_MAX) return JET_MAX;
    return value;
  endfunction

  function automatic map_t plateau_map(int threshold);
    /*verilator no_inline_task*/
    map_t map;
    int   level;
    int   c;
    int   r;
    int   shape;
    level = pick(threshold + 1, JET_MAX);
    if ($urandom % 8 == 0) level = JET_MAX;
    for (int k = 0; k < ELEMENTS; k++) begin
      int v;
      v = ($urandom % 4 == 0) ? level : pick(0, level - 1);
      if ($urandom % 3 != 0) v = pick(0, level - 1);
      map[k*JET_W+:JET_W] = JET_W'(v);
    end
    c = pick(0, COLUMNS - 1);
    r = pick(0, ROWS - 1);
    shape = pick(0, 5);
    case (shape)
      // a pair in any of the eight directions
      0: begin
        int dc;
        int dr;
        do begin
          dc = pick(-1, 1);
          dr = pick(-1, 1);
        end while (dc == 0 && dr == 0);
        map = with_value(map, c, r, level);
        map = with_value(map, c + dc, r + dr, level);
      end
      // a line of three to five in any direction
      1: begin
        int dc;
        int dr;
        int length;
        do begin
          dc = pick(-1, 1);
          dr = pick(-1, 1);
        end while (dc == 0 && dr == 0);
        length = pick(3, 5);
        for (int i = 0; i < length; i++) map = with_value(map, c + i * dc, r + i * dr, level);
      end
      // a 2x2 or 3x3 block
      2: begin
        int size;
        size = pick(2, 3);
        for (int i = 0; i < size; i++)
        for (int m = 0; m < size; m++) map = with_value(map, c + i, r + m, level);
      end
      // a random walk
      default: begin
        int length;
        length = pick(2, 7);
        for (int i = 0; i < length; i++) begin
          map = with_value(map, c, r, level);
          c += pick(-1, 1);
          r += pick(-1, 1);
        end
      end
    endcase
    return map;
  endfunction

  function automatic map_t random_map(map_kind_t kind, int threshold);
    /*verilator no_inline_task*/
    map_t map;
    int   levels[6];
    levels = '{
        0,
        clip(threshold - 1),
        clip(threshold),
        clip(threshold + 1),
        clip(threshold + 2),
        JET_MAX
    };
    map = '0;
    if (kind == MAP_PLATEAU) return plateau_map(threshold);
    for (int k = 0; k < ELEMENTS; k++) begin
      int v;
      case (kind)
        MAP_FULL: begin
          v = pick(0, JET_MAX);
          if ($urandom % 64 == 0) v = JET_MAX;
        end
        MAP_SMALL: v = pick(0, 3);
        MAP_EDGE_VALUES: v = levels[pick(0, 5)];
        MAP_LOW: v = pick(0, low_limit);
        MAP_SPARSE: v = ($urandom % 6 == 0) ? pick(1, JET_MAX) : 0;
        default: v = 0;
      endcase
      map[k*JET_W+:JET_W] = JET_W'(v);
    end
    return map;
  endfunction

  // one cycle: check the output, then apply the inputs of this cycle
  event stepped;

  task automatic step();
    logic reset_now;
    logic [TAG_W-1:0] tag_0;
    logic [TAG_W-1:0] tag_now;
    int slot;

    // output of this cycle against the input six cycles back
    if (armed && cycle - last_reset_cycle > longint'(STAGES)) begin
      slot = int'((cycle - longint'(STAGES)) % longint'(HISTORY));
      item_checks[history_item[slot]]++;
      if (object_column !== history_expected[slot]) begin
        mismatch_cycles++;
        if (!item_failed.exists(history_item[slot])) begin
          item_failed[history_item[slot]] = 1'b1;
          if (reports < MAX_REPORTS) begin
            reports++;
            for (int j = 0; j < COLUMNS; j++) begin
              logic [COLUMN_W-1:0] want;
              logic [COLUMN_W-1:0] seen;
              want = history_expected[slot][j*COLUMN_W+:COLUMN_W];
              seen = object_column[j*COLUMN_W+:COLUMN_W];
              if (seen !== want)
                $display(
                    "MISMATCH cycle %0d, case %s, item %0d, input at T0+%0d (T0+%0d out), T %0d, column %0d\n    stimulus:%s\n    expected: %s\n    seen:     %s (%h)",
                    cycle,
                    labels[history_label[slot]],
                    history_item[slot],
                    TAG_DELAY + history_phase[slot],
                    TAG_DELAY + history_phase[slot] + STAGES,
                    history_threshold[slot],
                    j,
                    map_text(
                        history_map[slot], j
                    ),
                    column_text(
                        want
                    ),
                    column_text(
                        seen
                    ),
                    seen
                );
            end
          end
        end
      end
    end

    // reset of this cycle
    reset_now = reset_left > 0;
    if (reset_now) begin
      reset_left--;
      last_reset_cycle = cycle;
      armed = 1'b1;
    end

    // tag at offset 0, and the crossing it opens
    tag_0 = '0;
    tag_0[`EB_TAG_PHASE] = phase_reg;
    tag_0[`EB_TAG_INDEX] = index_reg;
    tag_0[`EB_TAG_CROSSING] = index_reg;
    tag_0[`EB_TAG_SYNC] = 1'b1;
    tag_0[`EB_TAG_VALID] = 1'b1;
    if (!reset_now && phase_reg == '0) begin
      plan_t plan;
      logic  commit;
      commit = 1'b0;
      if (holdoff == 0 && commit_request && commit_shadow_set) begin
        commit = 1'b1;
        commit_request = 1'b0;
      end else if (holdoff == 0 && random_commits && !commit_request && $urandom % 4 == 0) begin
        commit = 1'b1;
      end
      if (commit) begin
        holdoff = HOLDOFF;
        commits_done++;
      end
      commit_crossing_reg   = commit;
      commit_all_phases_reg = ($urandom % 2) == 1;
      if (directed.size() != 0) begin
        plan = directed.pop_front();
      end else begin
        plan.map   = random_map(map_kind, map_threshold);
        plan.label = 16'(label_now);
      end
      plans.push_back(plan);
    end
    tag_0[`EB_TAG_COMMIT] = commit_crossing_reg && (commit_all_phases_reg || phase_reg == '0);

    // shadow register, never written in the hold-off
    if (holdoff == 0) begin
      if (commit_request) begin
        shadow = commit_value;
        commit_shadow_set = 1'b1;
      end else if (random_shadow && $urandom % 16 == 0) begin
        shadow = ($urandom % 4 == 0) ? pick(0, 15) : pick(0, JET_MAX);
      end
    end
    if (holdoff > 0) holdoff--;

    // tag at offset 95: a new crossing takes the next planned map, and a
    // commit takes the shadow
    tag_now = chain[TAG_DELAY-1];
    if (!reset_now && tag_now[`EB_TAG_VALID] && tag_now[`EB_TAG_PHASE] == '0) begin
      plan_t plan;
      if (plans.size() == 0) $fatal(1, "no map planned for the crossing at tag_95");
      plan = plans.pop_front();
      if (!free_running) begin
        current_map = plan.map;
        current_label = int'(plan.label);
        current_item = items++;
        expected_stale = 1'b1;
      end
      if (tag_now[`EB_TAG_COMMIT]) begin
        active_threshold = shadow;
        expected_stale   = 1'b1;
        count_commits++;
      end
    end
    if (free_running && !reset_now) begin
      current_map = random_map(map_kind, active_threshold);
      current_label = label_now;
      current_item = items++;
      expected_stale = 1'b1;
      count_free_items++;
    end
    if (reset_now) begin
      active_threshold = int'(`EB_SEED_THR_DEFAULT);
      expected_stale   = 1'b1;
      plans.delete();
      current_label = label_of("map held over a reset");
      current_item  = items++;
    end

    if (expected_stale) begin
      expected_now = reference(current_map, active_threshold);
      expected_threshold = active_threshold;
      if (!reset_now) note_coverage(current_map, active_threshold, expected_now);
      expected_stale = 1'b0;
    end
    slot = int'(cycle % longint'(HISTORY));
    history_map[slot] = current_map;
    history_threshold[slot] = expected_threshold;
    history_expected[slot] = expected_now;
    history_item[slot] = current_item;
    history_label[slot] = current_label;
    history_phase[slot] = int'(tag_now[`EB_TAG_PHASE]);

    // drive the inputs of this cycle
    rst_n = !reset_now;
    tag_95 = tag_now;
    seed_threshold = `EB_SEED_THR_W'(shadow);
    jet_element = current_map;

    // registers of the tag chain at the coming edge
    if (reset_now) begin
      phase_reg = '0;
      index_reg = '0;
      commit_crossing_reg = 1'b0;
      for (int k = 0; k < TAG_DELAY; k++) chain[k] = '0;
    end else begin
      for (int k = TAG_DELAY - 1; k > 0; k--) chain[k] = chain[k-1];
      chain[0]  = tag_0;
      phase_reg = (phase_reg == 4'(PHASES - 1)) ? '0 : phase_reg + 1'b1;
      if (phase_reg == '0) index_reg = index_reg + 1'b1;
    end
    cycle++;
  endtask

  // The scenario runs after the step of each cycle and sets up the next.
  always @(negedge clk) begin
    step();
    ->stepped;
  end

  // scenario helpers
  task automatic cycles(int count);
    repeat (count) @(stepped);
  endtask

  // until the maps queued so far are on the output
  task automatic drain();
    while (directed.size() != 0) @(stepped);
    cycles(TAG_DELAY + PHASES + STAGES + 2);
  endtask

  task automatic send(map_t map, string name);
    plan_t plan;
    plan.map   = map;
    plan.label = 16'(label_of(name));
    directed.push_back(plan);
  endtask

  // commit a threshold; maps queued after this see it
  task automatic commit_threshold(int value);
    drain();
    map_kind = MAP_FULL;
    label_now = label_of("random map next to a commit");
    commit_value = value;
    commit_request = 1'b1;
    commit_shadow_set = 1'b0;
    while (commit_request) @(stepped);
    map_threshold = value;
  endtask

  task automatic reset_for(int count);
    reset_left = count;
    cycles(count);
  endtask

  task automatic random_run(map_kind_t kind, int crossings, string name);
    map_kind  = kind;
    label_now = label_of(name);
    cycles(crossings * PHASES);
  endtask

  // directed maps
  function automatic map_t background(int limit);
    /*verilator no_inline_task*/
    map_t map;
    for (int k = 0; k < ELEMENTS; k++) map[k*JET_W+:JET_W] = JET_W'(pick(0, limit));
    return map;
  endfunction

  task automatic check_example();
    map_t map;
    objects_t objects;
    logic [COLUMN_W-1:0] column;
    if (COLUMNS < 2) return;
    map = example_map(0, 2);
    objects = reference(map, 50);
    column = objects[0+:COLUMN_W];
    if (column[`EB_OBJECT_COUNT] != 4'd2 ||
        column[COLUMN_W-5-:SLOT_W] != {4'd3, 1'b0, 16'd240} ||
        column[COLUMN_W-5-SLOT_W-:SLOT_W] != {4'd5, 1'b0, 16'd240} ||
        column[COLUMN_W-5-2*SLOT_W:0] != '0 ||
        objects[COLUMNS*COLUMN_W-1:COLUMN_W] != '0)
      $fatal(1, "reference objects of the example: %s", column_text(column));
    if (payload_word(
            column, 1
        ) != 16'h2300 || payload_word(
            column, 2
        ) != 16'h7828 || payload_word(
            column, 3
        ) != 16'h03C0 || payload_word(
            column, 4
        ) != 16'h0000)
      $fatal(
          1,
          "reference payload of the example: %h %h %h",
          payload_word(
              column, 1
          ),
          payload_word(
              column, 2
          ),
          payload_word(
              column, 3
          )
      );
  endtask

  function automatic map_t example_map(int first_column, int columns);
    /*verilator no_inline_task*/
    map_t map;
    map = '0;
    for (int c = first_column; c < first_column + columns; c++)
    for (int r = 2; r <= 6; r++) map = with_value(map, c, r, 10);
    map = with_value(map, first_column, 3, 100);
    map = with_value(map, first_column, 5, 100);
    if (columns > 1) map = with_value(map, first_column + 1, 4, 100);
    return map;
  endfunction

  task automatic example_cases();
    if (COLUMNS < 2) begin
      // only column 0: elements 3 and 5 are the seeds, each with ET 120
      send(example_map(0, 1), "example, one column");
      return;
    end
    send(example_map(0, 2), "example of the specification");
    for (int c = 1; c + 1 < COLUMNS; c++) send(example_map(c, 2), "example moved right");
  endtask

  function automatic map_t peak_map(int element, int threshold, logic pair);
    /*verilator no_inline_task*/
    map_t map;
    int   dc;
    int   dr;
    map = background(threshold + 200);
    if (!pair)
      return with_value(
          map, element / ROWS, element % ROWS, pick(threshold + 300, threshold + 400)
      );
    do begin
      dc = pick(-1, 1);
      dr = pick(-1, 1);
    end while (dc == 0 && dr == 0);
    map = with_value(map, element / ROWS, element % ROWS, threshold + 500);
    return with_value(map, element / ROWS + dc, element % ROWS + dr, threshold + 500);
  endfunction

  function automatic map_t direction_map(int dc, int dr, int threshold, logic corners);
    /*verilator no_inline_task*/
    map_t map;
    map = background(threshold + 10);
    if (!corners) begin
      map = with_value(map, COLUMNS / 2, 7, threshold + 50);
      return with_value(map, COLUMNS / 2 + dc, 7 + dr, threshold + 50);
    end
    map = with_value(map, 0, 0, threshold + 50);
    map = with_value(map, dc, dr, threshold + 50);
    map = with_value(map, COLUMNS - 1, ROWS - 1, threshold + 60);
    return with_value(map, COLUMNS - 1 + dc, ROWS - 1 + dr, threshold + 60);
  endfunction

  // one peak, then a pair, at every element, and pairs in every direction
  task automatic edge_cases(int threshold);
    for (int k = 0; k < ELEMENTS; k++) begin
      send(peak_map(k, threshold, 1'b0), "single peak at every element");
      send(peak_map(k, threshold, 1'b1), "equal pair at every element");
    end
    for (int d = 0; d < 9; d++) begin
      if (d == 4) continue;
      send(direction_map(d / 3 - 1, d % 3 - 1, threshold, 1'b0), "equal pair in every direction");
      send(direction_map(d / 3 - 1, d % 3 - 1, threshold, 1'b1),
           "equal pair in every direction at the corners");
    end
  endtask

  // eight seeds in two columns that are not neighbours, or in the one column
  function automatic map_t dense_map(int a, int b, int variant, int threshold);
    /*verilator no_inline_task*/
    map_t map;
    int   high;
    case (variant)
      0: begin
        high = pick(threshold + 100, 3000);
        map  = background(high - 1);
      end
      1: begin
        high = pick(threshold + 100, 3000);
        map  = background(high - 50);
      end
      2: begin
        high = JET_MAX;
        map  = background(JET_MAX - 1);
      end
      default: begin
        high = 4094;
        for (int k = 0; k < ELEMENTS; k++) map[k*JET_W+:JET_W] = JET_W'(4093);
      end
    endcase
    // seeds of different values in variant 1, each still a maximum
    for (int r = 0; r < ROWS; r += 2) begin
      map = with_value(map, a, r, (variant == 1) ? high - r : high);
      map = with_value(map, b, r, (variant == 1) ? high - 2 * r : high);
    end
    return map;
  endfunction

  task automatic dense_cases(int threshold);
    for (int a = 0; a < COLUMNS; a++) begin
      for (int b = a; b < COLUMNS; b++) begin
        if (b != a && b - a < 2) continue;
        if (b == a && COLUMNS > 1) continue;
        for (int variant = 0; variant < 4; variant++)
        send(dense_map(a, b, variant, threshold), "eight seeds in a column");
      end
    end
  endtask

  // saturated elements inside and just outside a window
  function automatic map_t saturation_map(int kind);
    /*verilator no_inline_task*/
    map_t map;
    int   c;
    int   r;
    int   dc;
    int   dr;
    c   = pick(0, COLUMNS - 1);
    r   = pick(0, ROWS - 1);
    map = background(2000);
    case (kind)
      // the seed itself
      0: return with_value(map, c, r, JET_MAX);
      // a saturated neighbour of a saturated seed
      1: begin
        do begin
          dc = pick(-1, 1);
          dr = pick(-1, 1);
        end while (dc == 0 && dr == 0);
        map = with_value(map, c, r, JET_MAX);
        return with_value(map, c + dc, r + dr, JET_MAX);
      end
      // a saturated element two places away
      default: begin
        do begin
          dc = pick(-2, 2);
          dr = pick(-2, 2);
        end while (dc > -2 && dc < 2 && dr > -2 && dr < 2);
        map = with_value(map, c, r, 3000);
        return with_value(map, c + dc, r + dr, JET_MAX);
      end
    endcase
  endfunction

  task automatic saturation_cases();
    for (int n = 0; n < 4 * ELEMENTS; n++) begin
      case (n % 4)
        0: send(saturation_map(0), "saturated seed");
        1: send(saturation_map(1), "two saturated neighbours");
        default: send(saturation_map(2), "saturated element just outside the window");
      endcase
    end
  endtask

  function automatic map_t near_threshold_map(int threshold);
    /*verilator no_inline_task*/
    map_t map;
    int   c;
    int   r;
    c   = pick(0, COLUMNS - 1);
    r   = pick(0, ROWS - 1);
    map = background(clip(threshold - 1));
    map = with_value(map, c, r, threshold);
    if (threshold < JET_MAX) map = with_value(map, COLUMNS - 1 - c, ROWS - 1 - r, threshold + 1);
    return map;
  endfunction

  task automatic threshold_cases(int threshold);
    commit_threshold(threshold);
    for (int n = 0; n < 20; n++)
      send(random_map(MAP_EDGE_VALUES, threshold), "values at T and T+1");
    for (int n = 0; n < 6; n++) send(near_threshold_map(threshold), "one element at T, one at T+1");
    drain();
  endtask

  initial begin
    rst_n = 1'b0;
    tag_95 = '0;
    seed_threshold = '0;
    jet_element = '0;
    cycle = 0;
    armed = 1'b0;
    last_reset_cycle = 0;
    reset_left = 0;
    phase_reg = '0;
    index_reg = '0;
    commit_crossing_reg = 1'b0;
    commit_all_phases_reg = 1'b0;
    for (int k = 0; k < TAG_DELAY; k++) chain[k] = '0;
    holdoff = 0;
    random_shadow = 1'b0;
    random_commits = 1'b0;
    commit_value = 0;
    commit_request = 1'b0;
    commit_shadow_set = 1'b0;
    commits_done = 0;
    shadow = 0;
    active_threshold = 0;
    map_kind = MAP_ZERO;
    free_running = 1'b0;
    label_now = label_of("zero map");
    current_map = '0;
    current_label = label_now;
    current_item = 0;
    items = 1;
    expected_stale = 1'b1;
    expected_threshold = 0;
    mismatch_cycles = 0;
    reports = 0;
    reference_overflow = 0;
    map_threshold = 0;
    low_limit = 0;
    count_objects = 0;
    count_saturated = 0;
    count_full_columns = 0;
    count_full_maps = 0;
    count_tie_seeds = 0;
    count_at_threshold = 0;
    count_above_threshold = 0;
    count_edge_seeds = 0;
    count_corner_seeds = 0;
    count_large_et = 0;
    count_after_reset_low = 0;
    count_off_maps = 0;
    count_commits = 0;
    count_free_items = 0;
  end

  initial begin
    int passed;
    int failed;
    int low_seeds;

    check_example();

    // reset, then zero maps at the reset threshold
    @(stepped);
    reset_for(3);
    random_run(MAP_ZERO, 10, "zero map");
    random_run(MAP_FULL, 20, "random map, T 0");

    // the example, then the other directed cases
    commit_threshold(50);
    example_cases();
    drain();
    commit_threshold(pick(20, 100));
    edge_cases(map_threshold);
    for (int n = 0; n < 120; n++) send(plateau_map(map_threshold), "plateau");
    drain();
    commit_threshold(pick(0, 200));
    dense_cases(map_threshold);
    drain();
    commit_threshold(pick(0, 1500));
    saturation_cases();
    drain();
    threshold_cases(1);
    threshold_cases(pick(2, 4093));
    threshold_cases(4094);
    threshold_cases(JET_MAX);
    random_run(MAP_FULL, 20, "random map, T 4095");
    random_run(MAP_SPARSE, 20, "sparse map, T 4095");
    commit_threshold(0);
    random_run(MAP_SMALL, 60, "values 0 to 3, T 0");
    commit_threshold(1);
    random_run(MAP_SMALL, 60, "values 0 to 3, T 1");

    // random maps with random shadow writes and commits
    random_shadow  = 1'b1;
    random_commits = 1'b1;
    random_run(MAP_FULL, 400, "random map, random commits");
    random_run(MAP_SPARSE, 200, "sparse map, random commits");
    random_run(MAP_PLATEAU, 300, "plateau, random commits");
    random_run(MAP_SMALL, 300, "values 0 to 3, random commits");
    random_shadow  = 1'b0;
    random_commits = 1'b0;

    // resets in traffic: the active threshold returns to 0
    for (int n = 0; n < 6; n++) begin
      commit_threshold(pick(300, 1500));
      low_limit = map_threshold;
      random_run(MAP_LOW, pick(3, 12), "low map before reset");
      cycles(pick(0, PHASES - 1));
      low_seeds = count_after_reset_low;
      reset_for(pick(1, 3));
      map_threshold = 0;
      random_run(MAP_LOW, 20, "low map after reset, T 0");
      if (count_after_reset_low == low_seeds)
        $display("note: no seed at or below the old threshold after reset %0d", n);
      commit_threshold(pick(1, 100));
      random_run(MAP_FULL, 10, "random map, commit after reset");
      low_limit = 0;
    end

    // a reset that cuts a commit short, in the chain or just taken
    for (int n = 0; n < 4; n++) begin
      commit_threshold(pick(300, 1500));
      low_limit = map_threshold;
      commit_value = pick(2000, 3000);
      commit_request = 1'b1;
      commit_shadow_set = 1'b0;
      map_kind = MAP_LOW;
      label_now = label_of("reset around a commit");
      while (commit_request) @(stepped);
      cycles(TAG_DELAY - 3 + 2 * n);
      reset_for(1);
      map_threshold = 0;
      random_run(MAP_LOW, 20, "low map after reset, T 0");
      low_limit = 0;
    end

    // free-running pipeline: a new map every cycle
    commit_threshold(pick(0, 100));
    drain();
    free_running = 1'b1;
    random_run(MAP_FULL, 10, "new map every cycle");
    random_run(MAP_PLATEAU, 10, "new map every cycle");
    free_running = 1'b0;
    random_run(MAP_SMALL, 4, "values 0 to 3");

    drain();
    cycles(STAGES + 2);

    passed = 0;
    failed = 0;
    foreach (item_checks[item]) begin
      if (item_checks[item] == 0) continue;
      if (item_failed.exists(item)) failed++;
      else passed++;
    end

    $display(
        "eb_cluster_tb NUM_SLICES=%0d: %0d cycles, %0d commits, %0d objects, %0d saturated, %0d tie seeds, %0d full columns, %0d full maps",
        NUM_SLICES, cycle, count_commits, count_objects, count_saturated, count_tie_seeds,
        count_full_columns, count_full_maps);
    $display(
        "  seeds at T+1 %0d, maxima at T %0d, edge %0d, corner %0d, ET over %0d: %0d, low seeds after reset %0d, maps at T 4095 %0d, free items %0d",
        count_above_threshold, count_at_threshold, count_edge_seeds, count_corner_seeds, LARGE_ET,
        count_large_et, count_after_reset_low, count_off_maps, count_free_items);
    $display("  %0d mismatching cycles", mismatch_cycles);

    // the cases must have been reached
    if (reference_overflow != 0) failed++;
    if (count_saturated == 0 || count_tie_seeds == 0 || count_full_columns == 0 ||
        count_full_maps == 0 || count_above_threshold == 0 || count_at_threshold == 0 ||
        count_corner_seeds == 0 || count_large_et == 0 || count_after_reset_low == 0 ||
        count_off_maps == 0 || count_commits < 20 || count_free_items == 0) begin
      $display("FAIL: a case was not reached");
      failed++;
    end

    if (failed == 0) $display("PASS eb_cluster_tb");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("eb_cluster_tb: %0d failed", failed);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
