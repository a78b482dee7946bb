// Trigger objects: jet-element maps built from exact tower ETs, with the elements and objects of
// every map held to our own reading of the seed rule

localparam int CLUSTER_ROWS = 15;
localparam int CLUSTER_SLOTS = 8;
localparam int CLUSTER_SATURATED = 4095;
localparam int CLUSTER_TOWER_TOP = 1022;  // a tower at 1023 saturates its element
localparam int CLUSTER_ET_SATURATED = 65535;
localparam int CLUSTER_SETTLE = 8;  // crossings until the model knows the objects of a crossing

// Seeds and objects of one grid of jet elements
class eb_cluster_grid;
  int columns;
  int value[];
  int threshold;
  int count[];
  int slot[];  // 8 per column: (row << 17) | (saturated << 16) | cluster ET
  int plateau_seeds;  // seeds with an equal higher neighbour
  int saturated_objects;

  function new(int columns);
    this.columns = columns;
    value = new[CLUSTER_ROWS * columns];
    count = new[columns];
    slot = new[CLUSTER_SLOTS * columns];
  endfunction

  function int at(int column, int row);
    if (column < 0 || column >= columns || row < 0 || row >= CLUSTER_ROWS) return 0;
    return value[CLUSTER_ROWS*column+row];
  endfunction

  // places outside the build are dropped, so a large-build shape clips to the small grid
  function void put(int column, int row, int v);
    if (column < columns) value[CLUSTER_ROWS*column+row] = v;
  endfunction

  function bit is_seed(int column, int row, output bit tie);
    int v = at(column, row);
    tie = 0;
    if (v <= threshold) return 0;
    for (int dc = -1; dc <= 1; dc++) begin
      for (int dr = -1; dr <= 1; dr++) begin
        int other;
        bit lower;
        if (dc == 0 && dr == 0) continue;
        other = at(column + dc, row + dr);
        lower = dc < 0 || (dc == 0 && dr < 0);
        if (lower ? v <= other : v < other) return 0;
        if (!lower && v == other) tie = 1;
      end
    end
    return 1;
  endfunction

  function void search();
    plateau_seeds = 0;
    saturated_objects = 0;
    foreach (slot[i]) slot[i] = 0;
    for (int column = 0; column < columns; column++) begin
      count[column] = 0;
      for (int row = 0; row < CLUSTER_ROWS; row++) begin
        int sum = 0;
        bit saturated = 0;
        bit tie;
        if (!is_seed(column, row, tie)) continue;
        for (int dc = -1; dc <= 1; dc++) begin
          for (int dr = -1; dr <= 1; dr++) begin
            int v = at(column + dc, row + dr);
            sum += v;
            if (v == CLUSTER_SATURATED) saturated = 1;
          end
        end
        if (saturated) begin
          sum = CLUSTER_ET_SATURATED;
          saturated_objects++;
        end
        if (tie) plateau_seeds++;
        slot[CLUSTER_SLOTS*column+count[column]] = (row << 17) | (int'(saturated) << 16) | sum;
        count[column]++;
      end
    end
  endfunction

  // bit r set for a seed in row r
  function int seed_rows(int column);
    int rows = 0;
    for (int i = 0; i < count[column]; i++) begin
      rows |= 1 << ((slot[CLUSTER_SLOTS*column+i] >> 17) & 15);
    end
    return rows;
  endfunction
endclass

class eb_cluster_map;
  eb_cluster_grid grid;
  string label;
  int half = -1;  // -1 every tower, else only towers 4k + half and 4k + half + 2
  int expected_rows[$];  // seed rows worked out by hand, one mask per column
  int parity[$];  // channels given a parity error in this crossing
  bit checked;
  bit port_seen;

  function new(int columns, string label, int half);
    grid = new(columns);
    this.label = label;
    this.half = half;
  endfunction
endclass

class eb_test_cluster extends eb_test_base;
  int columns;
  int elements;
  longint seq_offset;
  int threshold;  // written at every setup
  int shadow;  // SEED_THRESHOLD as last written
  bit oversampled;
  bit masked[240];
  eb_cluster_map maps[longint];
  longint last_placed = -10;
  int tower_of[longint];  // (crossing * 256 + channel)
  longint change_seq[$];  // threshold in force from each crossing on
  int change_value[$];
  string missing;

  int maps_checked;
  int objects;
  int saturated_objects;
  int plateau_seeds;
  int columns_with[CLUSTER_SLOTS+1];
  int decoys;
  int parity_towers;
  int port_frames;

  function new(eb_env env, string name);
    super.new(env, name);
    columns = knobs.num_slices / 4;
    elements = CLUSTER_ROWS * columns;
    knobs.orbit_length = 40;
    env.fe.orbit_length = 40;
    // With no noise, a zero pedestal and the reset values of the channel registers (a2 = 1,
    // slope 256), the tower ET of a crossing between two zero samples is its raw code.
    knobs.noise_sigma = 0;
    knobs.pedestal = 0;
    foreach (env.fe.lanes[s]) foreach (env.fe.lanes[s].pedestal[c]) env.fe.lanes[s].pedestal[c] = 0;
  endfunction

  function void require(bit condition, string what);
    if (condition || missing != "") return;
    missing = what;
    env.sb.note($sformatf("requirement of the test not met: %s", what));
  endfunction

  virtual task run();
    env.reset(6);
    configure();
    fork
      watch_ports();
    join_none
    body();
    finish_cluster();
  endtask

  // Only the globals are written: the channels keep their reset values. VETO 0 lets a channel be
  // identified in every other crossing.
  task configure(bit write_threshold = 1);
    program_globals();
    env.write(REG_VETO, 32'd0);
    if (write_threshold) begin
      env.write(REG_SEED_THRESHOLD, 32'(threshold));
      shadow = threshold;
    end
    if (oversampled) env.write(OS_INPUT_MODE, 32'd1);
    for (int g = 0; g < 15 * knobs.num_slices; g++)
      if (masked[g]) void'(env.axil.post_write(channel_address(g, WORD_ALIGN), 32'h100));
    env.wait_axil_idle();
    // The commit request waits for the bunch-pattern clear after reset (256 cycles), and the
    // model leaves a commit in the 64 cycles after it open, so we wait out both.
    while (env.cycle < env.last_low_cycle + 400) env.wait_cycles(1);
    commit();
    synchronize();
    wait_lock();
    check_stop();
    do env.wait_cycles(1); while (env.fe.phase != 7);
    seq_offset   = env.fe.seq - eb_model_seq(env.sb.model);
    change_seq   = '{-1};
    change_value = '{shadow};
  endtask

  function int threshold_at(longint n);
    int value = change_value[0];
    foreach (change_seq[i]) if (change_seq[i] <= n) value = change_value[i];
    return value;
  endfunction

  task at_model_crossing(int x);
    while (!(eb_model_crossing(
        env.sb.model
    ) == x && eb_model_phase(
        env.sb.model
    ) == 0)) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  task wait_model(longint n);
    while (eb_model_seq(
        env.sb.model
    ) < n) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // a new threshold committed in mid-orbit, in force from the boundary it returns
  task set_threshold(int value, output longint boundary);
    at_model_crossing(4);
    env.write(REG_SEED_THRESHOLD, 32'(value));
    shadow = value;
    commit();
    boundary = eb_model_seq(env.sb.model) + (knobs.orbit_length - eb_model_crossing(env.sb.model));
    change_seq.push_back(boundary);
    change_value.push_back(value);
  endtask

  // Map building
  function eb_cluster_map new_map(string label, int half = -1);
    eb_cluster_map map = new(columns, label, half);
    return map;
  endfunction

  function bit in_half(int i, int half);
    return half < 0 || i % 2 == half;
  endfunction

  // a channel whose raw code never reaches the element: masked, partner or parity error
  function bit left_out(int g, eb_cluster_map map);
    if (masked[g] || (oversampled && env.fe.partner_channel(g))) return 1;
    foreach (map.parity[i]) if (map.parity[i] == g) return 1;
    return 0;
  endfunction

  // highest unsaturated value that the towers of element k can make
  function int reach(int k, eb_cluster_map map);
    int towers = 0;
    for (int i = 0; i < 4; i++) if (in_half(i, map.half) && !left_out(4 * k + i, map)) towers++;
    return towers * CLUSTER_TOWER_TOP;
  endfunction

  // Towers of the contributing slots that add up to value, split at random
  function bit split(int value, int contributing[$], inout int towers[4]);
    int m = contributing.size();
    if (value == 0) return 1;
    if (m == 0) return 0;
    if (value == CLUSTER_SATURATED) begin
      foreach (contributing[i]) towers[contributing[i]] = $urandom_range(0, CLUSTER_TOWER_TOP);
      towers[contributing[$urandom_range(0, m-1)]] = 1023;
      return 1;
    end
    if (value > m * CLUSTER_TOWER_TOP) return 0;
    foreach (contributing[i]) towers[contributing[i]] = value / m + int'(i < value % m);
    repeat (4) begin
      int from = contributing[$urandom_range(0, m-1)];
      int to = contributing[$urandom_range(0, m-1)];
      int room = towers[from] < CLUSTER_TOWER_TOP - towers[to] ?
          towers[from] : CLUSTER_TOWER_TOP - towers[to];
      int amount;
      if (from == to || room <= 0) continue;
      amount = $urandom_range(0, room);
      towers[from] -= amount;
      towers[to] += amount;
    end
    return 1;
  endfunction

  function bit tower_near(longint n, int g);
    return (tower_of.exists((n - 1) * 256 + g) && tower_of[(n-1)*256+g] != 0) ||
        (tower_of.exists((n + 1) * 256 + g) && tower_of[(n+1)*256+g] != 0);
  endfunction

  // The raw codes of crossing n (model seq) that give the map's elements. A left-out channel
  // gets a decoy code that would change its element if it were summed.
  function void put_map(longint n, eb_cluster_map map);
    longint at = n + seq_offset;
    if (at <= env.fe.seq) begin
      env.sb.error($sformatf("%s for crossing seq %0d", map.label, n), "placed ahead of its words",
                   $sformatf("front end at crossing seq %0d", env.fe.seq - seq_offset));
      return;
    end
    for (int k = 0; k < elements; k++) begin
      int towers[4] = '{0, 0, 0, 0};
      int contributing[$];
      for (int i = 0; i < 4; i++) begin
        if (!in_half(i, map.half)) continue;
        if (left_out(4 * k + i, map)) begin
          towers[i] = $urandom_range(600, CLUSTER_TOWER_TOP);
          decoys++;
        end else begin
          contributing.push_back(i);
        end
      end
      if (!split(map.grid.value[k], contributing, towers))
        env.sb.error($sformatf("%s, element %0d", map.label, k), "a value its towers can make",
                     $sformatf("%0d from %0d towers", map.grid.value[k], contributing.size()));
      for (int i = 0; i < 4; i++) begin
        int g = 4 * k + i;
        if (towers[i] == 0) continue;
        if (!left_out(g, map) && tower_near(n, g))
          env.sb.error($sformatf("%s, channel %0d of crossing seq %0d", map.label, g, n),
                       "no tower in the crossings next to it", "one placed there");
        tower_of[n*256+g] = towers[i];
        env.fe.set_sample(g, at, towers[i]);
      end
    end
    foreach (map.parity[i]) begin
      env.fe.lanes[map.parity[i]/15].inject_parity(at, map.parity[i] % 15);
      parity_towers++;
    end
    maps[n] = map;
    if (n > last_placed) last_placed = n;
  endfunction

  // the first crossing far enough ahead of the model and two after the latest map
  function longint fresh_seq();
    longint n = eb_model_seq(env.sb.model) + 4;
    return n > last_placed + 2 ? n : last_placed + 2;
  endfunction

  // places the map three crossings ahead of the model
  task place(longint n, eb_cluster_map map);
    wait_model(n - 3);
    put_map(n, map);
    check_ready();
  endtask

  // Checks
  function void check_map(longint n);
    eb_cluster_map  map = maps[n];
    eb_cluster_grid grid = map.grid;
    string          where = $sformatf("%s, crossing seq %0d", map.label, n);
    int             seen;
    map.checked = 1;
    maps_checked++;
    if (!map.port_seen)
      env.sb.error({"object-lane frame at the ports, ", where}, "compared", "never seen");
    grid.threshold = threshold_at(n);
    seen = eb_model_seed_threshold_of(env.sb.model, n);
    if (seen != grid.threshold)
      env.sb.error({"seed threshold in force, ", where}, $sformatf("%0d", grid.threshold),
                   $sformatf("%0d in the model", seen));
    for (int k = 0; k < elements; k++) begin
      seen = eb_model_jet_element(env.sb.model, n, k);
      if (seen != grid.value[k])
        env.sb.error($sformatf("jet element %0d, %s", k, where), $sformatf("%0d", grid.value[k]),
                     $sformatf("%0d in the model", seen));
    end
    grid.search();
    for (int j = 0; j < columns; j++) begin
      seen = eb_model_object_count(env.sb.model, n, j);
      if (seen != grid.count[j])
        env.sb.error($sformatf("objects of column %0d, %s (T = %0d)", j, where, grid.threshold),
                     $sformatf("%0d, seed rows %04x", grid.count[j], grid.seed_rows(j)), $sformatf(
                     "%0d in the model", seen));
      for (int i = 0; i < CLUSTER_SLOTS; i++) begin
        seen = eb_model_object_slot(env.sb.model, n, j, i);
        if (seen != grid.slot[CLUSTER_SLOTS*j+i])
          env.sb.error($sformatf("slot %0d of column %0d, %s (T = %0d)", i, j, where, grid.threshold
                       ), $sformatf("%06x", grid.slot[CLUSTER_SLOTS*j+i]), $sformatf(
                       "%06x in the model", seen));
      end
      if (map.expected_rows.size() == columns && grid.seed_rows(j) != map.expected_rows[j])
        env.sb.error($sformatf("seed rows of column %0d worked out for %s", j, where), $sformatf(
                     "%04x", map.expected_rows[j]), $sformatf("%04x by the rule", grid.seed_rows(j)
                     ));
      columns_with[grid.count[j]]++;
      objects += grid.count[j];
    end
    saturated_objects += grid.saturated_objects;
    plateau_seeds += grid.plateau_seeds;
  endfunction

  function void check_ready();
    longint now = eb_model_seq(env.sb.model);
    foreach (maps[n]) if (!maps[n].checked && n + CLUSTER_SETTLE <= now) check_map(n);
  endfunction

  task settle();
    longint last = -1;
    foreach (maps[n]) if (!maps[n].checked && n > last) last = n;
    if (last >= 0) wait_model(last + CLUSTER_SETTLE);
    check_ready();
  endtask

  // maps of crossings that a reset cuts off are never checked
  // Crossing numbers start again after a reset, so the maps go with it
  function void forget();
    maps.delete();
    tower_of.delete();
    last_placed = -10;
  endfunction

  // Object-lane payload of a column as the interface packs it, with flag bit 2 and without
  // bits 3 and 1, which the scoreboard checks
  function bit [207:0] payload(eb_cluster_grid grid, int column);
    bit [207:0] bits = '0;
    bits[207:204] = 4'(grid.count[column]);
    for (int i = 0; i < CLUSTER_SLOTS; i++) begin
      bits[203-21*i-:21] = 21'(grid.slot[CLUSTER_SLOTS*column+i]);
      if (i < grid.count[column] && grid.slot[CLUSTER_SLOTS*column+i][16]) bits[2] = 1;
    end
    return bits;
  endfunction

  // The object lanes of every map's frame, word by word at the ports, against our own search.
  // The frame of crossing n starts 105 cycles after T0(n), seven crossings on.
  task watch_ports();
    forever begin
      @(negedge env.port.clk);
      if (env.port.lane_sof === 1'b1 && env.port.object_data[3] === 1'b0) begin
        longint s = eb_model_seq(env.sb.model);
        for (longint n = s - 8; n <= s - 6; n++) begin
          if (maps.exists(
                  n
              ) && !maps[n].port_seen && eb_model_crossing_of(
                  env.sb.model, n
              ) == int'(env.port.object_data[15:4])) begin
            compare_frame(n);
            break;
          end
        end
      end
    end
  endtask

  task compare_frame(longint n);
    eb_cluster_map          map = maps[n];
    eb_cluster_grid         grid = map.grid;
    bit             [207:0] want            [4];
    map.port_seen  = 1;
    grid.threshold = threshold_at(n);
    grid.search();
    for (int j = 0; j < columns; j++) want[j] = payload(grid, j);
    for (int w = 1; w <= 13; w++) begin
      @(negedge env.port.clk);
      for (int j = 0; j < columns; j++) begin
        bit [15:0] expected = want[j][207-16*(w-1)-:16];
        bit [15:0] seen = env.port.object_data[16*j+:16];
        bit [15:0] checked_bits = w == 13 ? 16'hFFF5 : 16'hFFFF;
        if (((expected ^ seen) & checked_bits) != 0)
          env.sb.error(
              $sformatf(
              "object lane %0d word %0d at the port, %s, crossing seq %0d", j, w, map.label, n),
              $sformatf("%04x (bits %04x)", expected, checked_bits), $sformatf("%04x", seen));
      end
    end
    port_frames++;
  endtask

  // Random maps: values drawn from a small palette that holds 0, T, T + 1 and 4095, so that
  // ties, plateaus and values at the threshold are frequent, or from the whole range
  function eb_cluster_map random_map(string label, int t, int half = -1);
    eb_cluster_map map = new_map(label, half);
    fill_random(map, t);
    return map;
  endfunction

  function void fill_random(eb_cluster_map map, int t);
    int palette[$] = '{0, t, t + 1, CLUSTER_SATURATED};
    int kind = $urandom_range(0, 2);
    int few[3];
    repeat (3) palette.push_back($urandom_range(0, 4 * CLUSTER_TOWER_TOP));
    foreach (few[i]) few[i] = palette[$urandom_range(0, palette.size()-1)];
    for (int k = 0; k < elements; k++) begin
      int top = reach(k, map);
      int v;
      case (kind)
        0:
        v = $urandom_range(0, 1) ? palette[$urandom_range(0, palette.size()-1)] :
            $urandom_range(0, top);
        1: v = $urandom_range(0, 99) < 65 ? 0 : palette[$urandom_range(0, palette.size()-1)];
        default: v = few[$urandom_range(0, 2)];
      endcase
      if (top == 0) v = 0;
      else if (v != CLUSTER_SATURATED && v > top) v = top;
      map.grid.value[k] = v;
    end
  endfunction

  // seed rows worked out by hand, a mask per column, for as many columns as the build has
  function void expect_rows(eb_cluster_map map, int c0, int c1 = 0, int c2 = 0, int c3 = 0);
    int rows[4] = '{c0, c1, c2, c3};
    map.expected_rows.delete();
    for (int j = 0; j < columns; j++) map.expected_rows.push_back(rows[j]);
  endfunction

  task finish_cluster();
    run_crossings(2);
    settle();
    drain();
    read_readout_status();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    $display("%s: %0d object-lane frames of maps compared at the ports", name, port_frames);
    $display(
        "%s: %0d maps checked, %0d objects (%0d saturated, %0d on a plateau), columns with 0 to 8 objects: %0d %0d %0d %0d %0d %0d %0d %0d %0d, %0d decoy towers, %0d parity errors",
        name, maps_checked, objects, saturated_objects, plateau_seeds, columns_with[0],
        columns_with[1], columns_with[2], columns_with[3], columns_with[4], columns_with[5],
        columns_with[6], columns_with[7], columns_with[8], decoys, parity_towers);
    require(maps_checked > 0, "no map checked");
    if (failure == "" && env.sb.mismatches() == 0 && missing != "") failure = missing;
    report();
  endtask
endclass

// Random maps on every channel, threshold in mid-range
class eb_test_cluster_maps extends eb_test_cluster;
  localparam int MAPS = 40;

  function new(eb_env env);
    super.new(env, "cluster_maps");
    threshold  = 1500;
    min_events = 2;
  endfunction

  virtual task body();
    int busy_columns = 0;
    for (int i = 0; i < MAPS; i++) begin
      place(fresh_seq(), random_map("random map", threshold));
      if (i % 20 == 5) accept();
    end
    settle();
    for (int c = 3; c <= CLUSTER_SLOTS; c++) busy_columns += columns_with[c];
    require(columns_with[0] > 0 && busy_columns > 0,
            "no column without objects, or none with three or more");
    require(saturated_objects > 0, "no saturated object");
    require(plateau_seeds > 0, "no seed on a plateau");
  endtask
endclass

// Shapes worked out by hand, each in a crossing of its own
class eb_test_cluster_shapes extends eb_test_cluster;
  function new(eb_env env);
    super.new(env, "cluster_shapes");
    threshold = 50;
  endfunction

  function eb_cluster_map shape(string label);
    eb_cluster_map map = new_map(label);
    return map;
  endfunction

  function void column_fill(eb_cluster_map map, int column, int first_row, int last_row, int v);
    for (int r = first_row; r <= last_row; r++) map.grid.put(column, r, v);
  endfunction

  // every second row of a column from row 0, k seeds
  function void every_second(eb_cluster_map map, int column, int k, int v);
    for (int i = 0; i < k; i++) map.grid.put(column, 2 * i, v);
  endfunction

  function int second_rows(int k);
    int rows = 0;
    for (int i = 0; i < k; i++) rows |= 1 << (2 * i);
    return rows;
  endfunction

  // column 0 of the interface example gives the payload words 0x2300, 0x7828 and 0x03C0
  function void example_words(eb_cluster_map map);
    bit [207:0] bits;
    bit [ 15:0] words[13] = '{'h2300, 'h7828, 'h03C0, 0, 0, 0, 0, 0, 0, 0, 0, 0, 0};
    map.grid.threshold = 50;
    map.grid.search();
    bits = payload(map.grid, 0);
    foreach (words[w])
    if (bits[207-16*w-:16] != words[w])
      env.sb.error($sformatf("payload word %0d of the interface example", w + 1), $sformatf(
                   "%04x", words[w]), $sformatf("%04x packed by the test", bits[207-16*w-:16]));
  endfunction

  function void shapes_under_50(ref eb_cluster_map list[$]);
    eb_cluster_map map;
    bit wide = columns == 4;

    // vertical plateaus of two and three, and one on the bottom edge, in both edge columns
    map = shape("vertical plateaus");
    for (int column = 0; column < columns; column += 3) begin
      column_fill(map, column, 5, 6, 500);
      column_fill(map, column, 9, 11, 500);
      column_fill(map, column, 13, 14, 300);
    end
    expect_rows(map, 'h2220, 0, 0, 'h2220);
    list.push_back(map);

    if (wide) begin
      map = shape("horizontal plateaus");
      map.grid.put(1, 3, 500);
      map.grid.put(2, 3, 500);
      for (int column = 0; column < 4; column++) map.grid.put(column, 8, 700);
      map.grid.put(2, 13, 400);
      map.grid.put(3, 13, 400);
      expect_rows(map, 1 << 8, 1 << 3, 1 << 13, 0);
      list.push_back(map);

      map = shape("diagonal plateaus");
      map.grid.put(0, 1, 600);
      map.grid.put(1, 2, 600);
      map.grid.put(2, 5, 600);
      map.grid.put(3, 4, 600);
      map.grid.put(0, 10, 800);
      map.grid.put(1, 11, 800);
      map.grid.put(2, 12, 800);
      expect_rows(map, (1 << 1) | (1 << 10), 0, 1 << 5, 0);
      list.push_back(map);
    end

    // The bent plateau of the interface example, and its mirror image in columns 2 and 3, which
    // gives one seed only. The small build has the one-column counterpart: two seeds that share
    // the lower element between them.
    map = shape("bent plateau");
    column_fill(map, 0, 2, 6, 10);
    map.grid.put(0, 3, 100);
    map.grid.put(0, 5, 100);
    if (wide) begin
      column_fill(map, 1, 2, 6, 10);
      map.grid.put(1, 4, 100);
      column_fill(map, 2, 8, 12, 10);
      column_fill(map, 3, 8, 12, 10);
      map.grid.put(3, 9, 100);
      map.grid.put(3, 11, 100);
      map.grid.put(2, 10, 100);
      expect_rows(map, (1 << 3) | (1 << 5), 0, 1 << 10, 0);
      example_words(map);
    end else begin
      expect_rows(map, (1 << 3) | (1 << 5));
    end
    list.push_back(map);

    map = shape("corners and sides");
    map.grid.put(0, 0, 200);
    map.grid.put(0, 14, 210);
    map.grid.put(0, 7, 240);
    map.grid.put(3, 0, 220);
    map.grid.put(3, 14, 230);
    map.grid.put(3, 7, 250);
    expect_rows(map, 'h4081, 0, 0, 'h4081);
    list.push_back(map);

    if (wide) begin
      map = shape("top and bottom edges");
      map.grid.put(1, 0, 300);
      map.grid.put(2, 14, 310);
      expect_rows(map, 0, 1, 1 << 14, 0);
      list.push_back(map);
      map = shape("top and bottom edges, swapped");
      map.grid.put(2, 0, 320);
      map.grid.put(1, 14, 330);
      expect_rows(map, 0, 1 << 14, 1, 0);
      list.push_back(map);
    end

    // 8 seeds in each of two columns with higher values between, then saturated seeds
    map = shape("densest map");
    for (int column = 0; column < columns; column++)
    for (int r = 0; r < CLUSTER_ROWS; r++)
    map.grid.put(column, r, column % 2 ? 250 : (r % 2 ? 200 : 300));
    expect_rows(map, 'h5555, 0, 'h5555, 0);
    list.push_back(map);

    map = shape("densest map, saturated");
    for (int column = 0; column < columns; column++)
    for (int r = 0; r < CLUSTER_ROWS; r++)
    map.grid.put(column, r, (column % 2) == int'(wide) ? (r % 2 ? 1000 : 4095) : 2000);
    if (wide) expect_rows(map, 0, 'h5555, 0, 'h5555);
    else expect_rows(map, 'h5555);
    list.push_back(map);

    // Saturation inside windows (a plateau of 4095 and a corner) and just outside them: the
    // seed in row 8 shares row 9 with the saturated seed in row 10, and the one in row 13 has
    // a saturated element two columns away
    map = shape("saturation inside and outside windows");
    map.grid.put(0, 2, 4095);
    map.grid.put(0, 3, 4095);
    map.grid.put(0, 8, 3000);
    map.grid.put(0, 10, 4095);
    map.grid.put(0, 13, 3500);
    map.grid.put(2, 13, 4095);
    map.grid.put(3, 0, 4095);
    expect_rows(map, 'h2504, 0, 1 << 13, 1);
    list.push_back(map);

    // the largest unsaturated cluster ET, above 32767 on the large build
    map = shape("largest window sum");
    if (wide) begin
      column_fill(map, 0, 6, 8, 4087);
      map.grid.put(1, 6, 4087);
      map.grid.put(1, 7, 4088);
      map.grid.put(1, 8, 4088);
      column_fill(map, 2, 6, 8, 4088);
      expect_rows(map, 0, 1 << 7, 0, 0);
    end else begin
      map.grid.put(0, 6, 4087);
      map.grid.put(0, 7, 4088);
      map.grid.put(0, 8, 4088);
      expect_rows(map, 1 << 7);
    end
    list.push_back(map);

    map = shape("values at T and T + 1");
    map.grid.put(0, 1, 50);
    map.grid.put(0, 4, 51);
    map.grid.put(0, 7, 50);
    map.grid.put(0, 8, 51);
    map.grid.put(2, 1, 51);
    map.grid.put(3, 1, 50);
    expect_rows(map, (1 << 4) | (1 << 8), 0, 1 << 1, 0);
    list.push_back(map);

    // 0 to 8 seeds in a column
    for (int k = 0; k <= CLUSTER_SLOTS; k++) begin
      map = shape($sformatf("%0d seeds", k));
      every_second(map, 0, k, 300 + k);
      every_second(map, 2, CLUSTER_SLOTS - k, 400);
      expect_rows(map, second_rows(k), 0, second_rows(CLUSTER_SLOTS - k), 0);
      list.push_back(map);
    end
  endfunction

  virtual task body();
    eb_cluster_map list     [$];
    longint        boundary;

    shapes_under_50(list);
    foreach (list[i]) begin
      place(fresh_seq(), list[i]);
      if (i == 3) accept();
    end
    settle();

    // T = 4095: no object from saturated plateaus, saturated seeds or the highest values
    set_threshold(4095, boundary);
    for (int i = 0; i < 4; i++) begin
      eb_cluster_map map = shape("threshold 4095");
      for (int k = 0; k < elements; k++)
      map.grid.value[k] = i == 0 ? 4095 : (k % 3 == i % 3 ? 4095 : $urandom_range(0, 4088));
      expect_rows(map, 0);
      place(boundary + 1 + 2 * i, map);
    end
    settle();
    for (int k = 0; k <= CLUSTER_SLOTS; k++)
      require(columns_with[k] > 0, $sformatf("no column with %0d objects", k));
    require(saturated_objects > 0 && plateau_seeds > 0, "no saturated object or plateau seed");
  endtask
endclass

// SEED_THRESHOLD committed in mid-run during a burst of accepts: the maps of B - 3 to B + 2 are
// the same, one crossing apart on alternate towers, and lose three seeds per column at B
class eb_test_cluster_commit extends eb_test_cluster;
  localparam int OLD = 600;
  localparam int NEW = 1200;

  function new(eb_env env);
    super.new(env, "cluster_commit");
    threshold  = OLD;
    min_events = 6;
  endfunction

  function eb_cluster_map commit_map(longint n, longint boundary);
    eb_cluster_map map = new_map(
        $sformatf("map %0d crossings from the commit", n - boundary), int'(n % 2)
    );
    int old_rows = 0;
    int new_rows = 0;
    int seeds[5] = '{900, 1500, OLD + 1, NEW, NEW + 1};
    for (int column = 0; column < columns; column++) begin
      for (int r = 0; r < CLUSTER_ROWS; r++)
      map.grid.put(column, r, $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, OLD / 2));
      if (column % 2) continue;
      foreach (seeds[i]) map.grid.put(column, 1 + 3 * i, seeds[i]);
    end
    foreach (seeds[i]) begin
      if (seeds[i] > OLD) old_rows |= 1 << (1 + 3 * i);
      if (seeds[i] > NEW) new_rows |= 1 << (1 + 3 * i);
    end
    for (int column = 0; column < columns; column++)
    map.expected_rows.push_back(column % 2 ? 0 : (n < boundary ? old_rows : new_rows));
    return map;
  endfunction

  virtual task body();
    longint boundary;
    bit [31:0] value;

    // accepts in the crossings around the COMMIT write and around the boundary
    at_model_crossing(1);
    accept();
    env.wait_cycles(30);
    accept();
    set_threshold(NEW, boundary);
    accept();
    env.read(REG_SEED_THRESHOLD, value);
    if (value != NEW) require(0, $sformatf("SEED_THRESHOLD reads %0d after the write", value));
    for (longint n = boundary - 3; n <= boundary + 2; n++) begin
      place(n, commit_map(n, boundary));
      if (n % 2 == 0) accept();
    end
    settle();
    require(columns_with[5] + columns_with[2] > 0 && columns_with[5] == columns_with[2],
            "the maps did not lose three seeds per column at the boundary");
  endtask
endclass

// Software-masked channels and parity errors inside the windows
class eb_test_cluster_masked extends eb_test_cluster;
  function new(eb_env env);
    super.new(env, "cluster_masked");
    threshold = 300;
    // four channels in every column, on elements 1, 5, 10 and 14
    for (int j = 0; j < columns; j++) begin
      masked[60*j+5]  = 1;
      masked[60*j+22] = 1;
      masked[60*j+41] = 1;
      masked[60*j+58] = 1;
    end
  endfunction

  virtual task body();
    longint next;
    for (int i = 0; i < 8; i++)
      place(fresh_seq(), random_map("map with masked channels", threshold));
    accept();
    settle();

    // A parity error masks its channel until the flag is cleared, and the crossings within
    // three of a masked word are masked for identification, so each round keeps to itself.
    for (int round = 0; round < 3; round++) begin
      eb_cluster_map map;
      int parity[$];
      repeat (6) begin
        int g = $urandom_range(0, 15 * knobs.num_slices - 1);
        if (!masked[g]) parity.push_back(g);
      end
      next = eb_model_seq(env.sb.model) + 4;
      map = new_map("map with parity errors");
      map.parity = parity;
      fill_random(map, threshold);
      place(next, map);
      wait_model(next + 2);
      clear_channel_flags();
      run_crossings(6);
    end
    settle();
    require(decoys > 0 && parity_towers > 0, "no decoy on a masked channel");
  endtask
endclass

// Oversampled mode: the partner channels carry late samples that the elements leave out
class eb_test_cluster_oversampled extends eb_test_cluster;
  function new(eb_env env);
    super.new(env, "cluster_oversampled");
    threshold = 400;
    oversampled = 1;
    env.fe.oversampled = 1;
    env.fe.late_delay = 0;
  endfunction

  virtual task body();
    for (int i = 0; i < 16; i++) begin
      place(fresh_seq(), random_map("oversampled map", threshold));
      if (i == 5) accept();
    end
    settle();
    require(decoys > 0 && objects > 0, "no partner sample or no object");
  endtask
endclass

// Resets in traffic: with a SEED_THRESHOLD read and then a write in the first cycle after them,
// and alone, after which the active threshold is 0
class eb_test_cluster_reset extends eb_test_cluster;
  function new(eb_env env);
    super.new(env, "cluster_reset");
    threshold  = 700;
    // the accepts before each reset are cut with their events, only the last one leaves
    min_events = 1;
  endfunction

  task traffic(int count, int t);
    for (int i = 0; i < count; i++) place(fresh_seq(), random_map("map in traffic", t));
    settle();
  endtask

  // A reset of the given length while maps and an accept are in flight. The access is posted in
  // reset and starts in the first cycle after it.
  task reset_in_traffic(int length, bit read, bit write, int value);
    eb_axil_txn w;
    eb_axil_txn r;
    longint     first_open;
    place(fresh_seq(), random_map("map cut by the reset", threshold_at(0)));
    accept();
    env.wait_cycles(20);
    check_ready();
    knobs.axil_stagger = 0;
    env.reset_edges = length;
    env.wait_cycles(1);
    first_open = env.cycle + length + 2;
    if (read) r = env.axil.post_read(REG_SEED_THRESHOLD);
    if (write) w = env.axil.post_write(REG_SEED_THRESHOLD, 32'(value));
    env.wait_cycles(length + 2);
    forget();
    shadow = 0;
    if (read) begin
      while (!r.done) env.wait_cycles(1);
      $display("%s: SEED_THRESHOLD read posted in reset, AR at %0d, first open cycle %0d, data %0d",
               name, r.ar_cycle, first_open, r.rdata);
      require(!r.aborted && r.ar_cycle >= first_open, "read not taken after the reset");
      require(r.rdata == 0, "SEED_THRESHOLD does not read 0 after reset");
    end
    if (write) begin
      while (!w.done) env.wait_cycles(1);
      $display(
          "%s: SEED_THRESHOLD write posted in reset, AW at %0d, W at %0d, first open cycle %0d",
          name, w.aw_cycle, w.w_cycle, first_open);
      require(!w.aborted && w.aw_cycle >= first_open && w.w_cycle >= first_open,
              "write not taken after the reset");
      shadow = value;
    end
    knobs.axil_stagger = 1;
  endtask

  virtual task body();
    bit [31:0] value;
    knobs.tready_per_cent = 70;
    traffic(4, threshold);
    accept();

    // read in the first cycle after the reset, then a new value written and committed
    reset_in_traffic(3, 1, 0, 0);
    env.write(REG_SEED_THRESHOLD, 32'd250);
    shadow = 250;
    configure(0);
    traffic(4, 250);
    accept();

    // write in the first cycle after the reset, committed by the setup
    reset_in_traffic(1, 0, 1, 120);
    configure(0);
    env.read(REG_SEED_THRESHOLD, value);
    require(value == 120, "SEED_THRESHOLD does not read back the write after reset");
    traffic(4, 120);

    // a reset alone: the setup commits the reset value
    reset_in_traffic(2, 0, 0, 0);
    configure(0);
    env.read(REG_SEED_THRESHOLD, value);
    require(value == 0, "SEED_THRESHOLD does not read 0 after a reset");
    traffic(4, 0);
    accept();
    settle();
    require(maps_checked >= 12, "fewer maps checked than the rounds place");
  endtask
endclass

function automatic eb_test_base create_cluster_test(string name, eb_env env);
  eb_test_cluster_maps        maps;
  eb_test_cluster_shapes      shapes;
  eb_test_cluster_commit      cluster_commit;
  eb_test_cluster_masked      masked;
  eb_test_cluster_oversampled oversampled;
  eb_test_cluster_reset       cluster_reset;
  case (name)
    "cluster_maps": begin
      maps = new(env);
      return maps;
    end
    "cluster_shapes": begin
      shapes = new(env);
      return shapes;
    end
    "cluster_commit": begin
      cluster_commit = new(env);
      return cluster_commit;
    end
    "cluster_masked": begin
      masked = new(env);
      return masked;
    end
    "cluster_oversampled": begin
      oversampled = new(env);
      return oversampled;
    end
    "cluster_reset": begin
      cluster_reset = new(env);
      return cluster_reset;
    end
    default: return null;
  endcase
endfunction
