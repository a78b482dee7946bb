// Requests that meet: address writes during table and spy data accesses, and test-pulse commits

class eb_test_meet extends eb_test_base;
  string  missing;
  longint fires_model[$];  // crossing seq of every tp_fire, which the environment compares

  function new(eb_env env, string name, int orbit_length);
    super.new(env, name);
    knobs.orbit_length  = orbit_length;
    env.fe.orbit_length = orbit_length;
    knobs.axil_stagger  = 0;
  endfunction

  virtual task run();
    setup();
    fork
      watch_fires();
    join_none
    body();
    finish_meet();
  endtask

  task finish_meet();
    drain();
    read_readout_status();
    env.sb.finish();
    if (eb_model_events_pending(env.sb.model) > 0)
      failure = $sformatf(
          "%0d accepts never left as events", eb_model_events_pending(env.sb.model)
      );
    if (failure == "" && env.sb.mismatches() == 0 && missing != "") failure = missing;
    report();
  endtask

  task watch_fires();
    forever begin
      @(env.sampled);
      if (eb_model_tp_fire(env.sb.model) == 1) fires_model.push_back(eb_model_seq(env.sb.model));
    end
  endtask

  // The test also fails when the case it was written for never came up
  function void require(bit condition, string what);
    if (condition || missing != "") return;
    missing = what;
    env.sb.note($sformatf("requirement of the test not met: %s", what));
  endfunction

  function longint seq_now();
    return eb_model_seq(env.sb.model);
  endfunction

  // returns on the edge where the model shows phase p of crossing number x
  task at_crossing(int x, int p = 0);
    while (!(eb_model_crossing(env.sb.model) == x && eb_model_phase(env.sb.model) == p)) begin
      env.wait_cycles(1);
      check_stop();
    end
  endtask

  // a read that fails the test unless the model checks every bit of it
  task read_full(bit [15:0] addr, output bit [31:0] value);
    env.read(addr, value);
    if (env.sb.last_response != 0)
      require(0, $sformatf("read of 0x%04x: the model answers response %0d", addr,
                           env.sb.last_response));
    else if (env.sb.last_mask != '1)
      require(0, $sformatf("read of 0x%04x: the model checked bits %08x only", addr,
                           env.sb.last_mask));
  endtask
endclass

// TABLE_ADDR written while a TABLE_DATA read or write waits for its response. The access and
// its step of x come first, so a full TABLE_ADDR write stands as written and a partial one
// merges with the stepped address.
class eb_test_table_addr_meet extends eb_test_meet;
  int read_meets;
  int write_meets;
  int rounds;

  function new(eb_env env);
    super.new(env, "table_addr_meet", 64);
    min_events = 2;
  endfunction

  function int entry_value(int g, int x);
    return ((g * 677 + x * 131) % 8191) - 4095;
  endfunction

  function bit [31:0] table_addr(int g, int x, bit increment);
    return {increment, 7'b0, 8'(g), 4'b0, 12'(x)};
  endfunction

  // entries x - 1 to x + 2 of channel g, so a stepped read finds a known value
  task fill(int g, int x);
    env.write(REG_TABLE_ADDR, table_addr(g, (x + 4095) % 4096, 1));
    for (int i = -1; i <= 2; i++) env.write(REG_TABLE_DATA, 32'(entry_value(g, (x + i + 4096) % 4096)));
  endtask

  task check_address();
    bit [31:0] value;
    read_full(REG_TABLE_ADDR, value);
  endtask

  // TABLE_DATA read with AR in phase p, met by a TABLE_ADDR write posted `delay` cycles after AR
  task meet_read(bit [31:0] old_addr, bit [31:0] new_addr, bit [3:0] strb, int p, int delay);
    eb_axil_txn read;
    eb_axil_txn write;
    bit [31:0] value;
    env.write(REG_TABLE_ADDR, old_addr);
    check_address();
    at_crossing((eb_model_crossing(env.sb.model) + 2) % knobs.orbit_length, p);
    read = env.axil.post_read(REG_TABLE_DATA);
    while (!read.ar_done) env.wait_cycles(1);
    env.wait_cycles(delay);
    write = env.axil.post_write(REG_TABLE_ADDR, new_addr, strb);
    while (!read.done || !write.done) env.wait_cycles(1);
    if (write.handshake_cycle < read.r_valid_cycle) read_meets++;
    if (env.sb.last_mask != '1)
      require(0, $sformatf("TABLE_DATA read at %08x: the model checked bits %08x only", old_addr,
                           env.sb.last_mask));
    check_address();
    read_full(REG_TABLE_DATA, value);
    check_address();
    rounds++;
  endtask

  // TABLE_DATA write with the TABLE_ADDR write posted `delay` cycles after its handshake, without
  // waiting for its response, which BREADY holds back in every other round
  task meet_write(bit [31:0] old_addr, bit [31:0] new_addr, bit [3:0] strb, int data, int delay);
    eb_axil_txn data_write;
    eb_axil_txn addr_write;
    bit [31:0] value;
    int bready = knobs.bready_per_cent;
    env.write(REG_TABLE_ADDR, old_addr);
    check_address();
    if (rounds % 2 == 0) knobs.bready_per_cent = 0;
    data_write = env.axil.post_write(REG_TABLE_DATA, 32'(data));
    while (!data_write.reported) env.wait_cycles(1);
    env.wait_cycles(delay);
    addr_write = env.axil.post_write_overlapped(REG_TABLE_ADDR, new_addr, strb);
    env.wait_cycles(12);
    knobs.bready_per_cent = bready;
    while (!data_write.done || !addr_write.done) env.wait_cycles(1);
    if (addr_write.handshake_cycle >= 0 && addr_write.handshake_cycle < data_write.done_cycle)
      write_meets++;
    check_address();
    // the written entry, read back at the old address
    env.write(REG_TABLE_ADDR, {1'b0, old_addr[30:0]});
    read_full(REG_TABLE_DATA, value);
    if (value[12:0] !== 13'(data))
      env.sb.error($sformatf("TABLE_DATA written at %08x", old_addr), $sformatf("%04x", 13'(data)),
                   $sformatf("%04x", value[12:0]));
    rounds++;
  endtask

  virtual task body();
    int channels = 15 * knobs.num_slices;
    int g_old;
    int g_new;
    int x_old;
    int x_new;

    fill(10, 'hAEF);
    fill(46, 'h567);
    fill(10, 'h567);
    fill(46, 'hAEF);
    accept();

    // as filed: read at (10, 0xAEF), increment clear, then (46, 0x567) with increment set
    meet_read(32'h000A_0AEF, 32'h802E_0567, 4'hF, 13, 2);
    // increment set in the old address and clear in the new one, and set in both
    meet_read(32'h800A_0AEF, 32'h002E_0567, 4'hF, 4, 3);
    meet_read(32'h800A_0AEF, 32'h802E_0567, 4'hF, 9, 1);
    // partial writes: x only, then channel and increment only
    meet_read(32'h800A_0AEF, 32'h0000_0567, 4'h3, 0, 2);
    meet_read(32'h800A_0AEF, 32'h002E_0000, 4'hC, 7, 4);

    // TABLE_DATA writes met by a TABLE_ADDR write
    meet_write(32'h800A_0AEF, 32'h802E_0567, 4'hF, 1234, 0);
    meet_write(32'h800A_0AEF, 32'h002E_0567, 4'hF, -777, 2);
    meet_write(32'h000A_0AEF, 32'h802E_0567, 4'hF, 4000, 5);
    meet_write(32'h800A_0AEF, 32'h0000_0567, 4'h3, -4096, 1);

    // random channels, crossings, phases and placements within the wait
    for (int i = 0; i < 24; i++) begin
      // whole fields only, so every address the test can reach holds a written entry
      bit [3:0] strbs[] = '{4'hF, 4'hF, 4'h3, 4'hC, 4'h4, 4'h8, 4'hB};
      bit [3:0] strb = strbs[$urandom_range(0, strbs.size() - 1)];
      g_old = $urandom_range(0, channels - 1);
      g_new = $urandom_range(0, channels - 1);
      x_old = $urandom_range(0, 4095);
      x_new = $urandom_range(0, 4095);
      fill(g_old, x_old);
      fill(g_new, x_new);
      // a partial write may keep the old channel with the new x or the reverse
      fill(g_old, x_new);
      fill(g_new, x_old);
      if (i % 3 == 2)
        meet_write(table_addr(g_old, x_old, 1'($urandom)), table_addr(g_new, x_new, 1'($urandom)),
                   strb, $urandom_range(0, 8191) - 4096, $urandom_range(0, 6));
      else
        meet_read(table_addr(g_old, x_old, 1'($urandom)), table_addr(g_new, x_new, 1'($urandom)),
                  strb, $urandom_range(0, 14), $urandom_range(0, 14));
      if (i % 8 == 0) accept();
    end
    run_crossings(20);

    $display("%s: %0d rounds, %0d reads and %0d writes met by the TABLE_ADDR write", name, rounds,
             read_meets, write_meets);
    require(read_meets >= 10, $sformatf("%0d TABLE_DATA reads met by a TABLE_ADDR write",
                                        read_meets));
  endtask
endclass

// SPY_ADDR written while a SPY_DATA read of a frozen ring waits. The interface orders the two
// neither way, so the read and its step may come before the write (the word at the old address,
// SPY_ADDR as written) or after it (the word at the written address, SPY_ADDR one step on), and
// the model leaves that read open. The words at both addresses are read alone and checked by the
// model first, and a meeting read must show one of the two orders.
class eb_test_spy_addr_meet extends eb_test_meet;
  int meets;
  int read_first;
  int write_first;
  int distinct;

  function new(eb_env env);
    super.new(env, "spy_addr_meet", 64);
    min_events = 2;
    knobs.random_codes = 1;
    eb_model_status_enable(env.sb.model, 1, 0);
  endfunction

  function bit [8:0] step(bit [8:0] address);
    if (address[3:0] >= 14) return {address[8:4] + 5'd1, 4'd0};
    return {address[8:4], address[3:0] + 4'd1};
  endfunction

  function bit [8:0] random_address();
    return {5'($urandom_range(0, 31)), 4'($urandom_range(0, 14))};
  endfunction

  task round(int s, bit [8:0] old_address, bit [8:0] new_address, int delay);
    eb_axil_txn read;
    eb_axil_txn write;
    bit [31:0] old_word;
    bit [31:0] new_word;
    bit [31:0] address;
    bit met;
    env.write(lane_address(s, WORD_SPY_ADDR), 32'(old_address));
    env.read(lane_address(s, WORD_SPY_DATA), old_word);
    env.write(lane_address(s, WORD_SPY_ADDR), 32'(new_address));
    env.read(lane_address(s, WORD_SPY_DATA), new_word);
    env.write(lane_address(s, WORD_SPY_ADDR), 32'(old_address));

    read = env.axil.post_read(lane_address(s, WORD_SPY_DATA));
    while (!read.ar_done) env.wait_cycles(1);
    env.wait_cycles(delay);
    write = env.axil.post_write(lane_address(s, WORD_SPY_ADDR), 32'(new_address));
    while (!read.done || !write.done) env.wait_cycles(1);
    met = write.handshake_cycle < read.r_valid_cycle;
    env.read(lane_address(s, WORD_SPY_ADDR), address);

    if (old_word != new_word) distinct++;
    if (met) meets++;
    if (read.rdata == old_word && address == 32'(new_address)) read_first++;
    else if (read.rdata == new_word && address == 32'(step(new_address))) write_first++;
    else
      env.sb.error($sformatf(
                   "SPY_DATA read of slice %0d at %03x, SPY_ADDR %03x written %0d cycles after AR",
                   s, old_address, new_address, write.handshake_cycle - read.ar_cycle),
                   $sformatf("%08x with SPY_ADDR %03x, or %08x with %03x", old_word, new_address,
                             new_word, step(new_address)),
                   $sformatf("%08x with SPY_ADDR %03x", read.rdata, address));
    // a whole new address closes what the model left open
    env.write(lane_address(s, WORD_SPY_ADDR), 32'(random_address()));
  endtask

  virtual task body();
    env.write(REG_COMMAND, 32'h4);
    run_crossings(34);
    env.write(REG_COMMAND, 32'h2);
    run_crossings(24);
    accept();
    for (int i = 0; i < 30; i++) begin
      round($urandom_range(0, knobs.num_slices - 1), random_address(), random_address(),
            i < 4 ? i : $urandom_range(0, 4));
      if (i % 10 == 0) accept();
    end
    run_crossings(20);
    $display("%s: %0d rounds with distinct words, %0d met by the SPY_ADDR write, %0d in read-write order, %0d in write-read order",
             name, distinct, meets, read_first, write_first);
    require(distinct >= 20, $sformatf("%0d rounds whose two words differ", distinct));
    require(eb_model_status_stat(env.sb.model, STATUS_SPY_FROZEN) >= 40, $sformatf(
            "%0d SPY_DATA reads of a frozen ring compared",
            eb_model_status_stat(env.sb.model, STATUS_SPY_FROZEN)));
  endtask
endclass

// Test-pulse settings committed at boundary B act on pulses from B on. Every round checks the
// crossings that the model fires in against the ones worked out here, and the scoreboard checks
// tp_fire, the frame header flag and the internal accept's event against the model.
class eb_test_tp_commit extends eb_test_meet;
  int rounds;

  function new(eb_env env, string name);
    super.new(env, name, 32);
    min_events = 2;
  endfunction

  function bit [31:0] tp_config(int crossing, int delay);
    return 32'(crossing) | (32'(delay) << 16);
  endfunction

  function bit [31:0] tp_repeat(int count, int spacing);
    return 32'(count) | (32'(spacing) << 16);
  endfunction

  // settings committed at the next boundary; returns after the commit hold-off with the seq of
  // that boundary
  task settle(bit [31:0] config_value, bit [31:0] repeat_value, output longint boundary);
    env.write(REG_TP_CONFIG, config_value);
    env.write(REG_TP_REPEAT, repeat_value);
    commit();
    at_crossing(0);
    boundary = seq_now();
    at_crossing(10);
  endtask

  // waits out the sequence, then compares the fires from eight crossings before B on with the
  // expected crossings
  task expect_fires(string what, longint boundary, longint expected[$], int crossings_after = 40);
    longint seen[$];
    string expected_text = "";
    string seen_text = "";
    run_crossings(crossings_after);
    foreach (fires_model[i]) if (fires_model[i] >= boundary - 8) seen.push_back(fires_model[i]);
    foreach (expected[i]) expected_text = {expected_text, offset_text(expected[i] - boundary)};
    foreach (seen[i]) seen_text = {seen_text, offset_text(seen[i] - boundary)};
    if (seen_text == "") seen_text = " none";
    if (expected_text == "") expected_text = " none";
    if (seen != expected)
      require(0, $sformatf("%s: the model fires at%s, the specification at%s", what, seen_text,
                           expected_text));
    $display("%s %s: model fires at%s (B = seq %0d), %0d mismatches so far", name, what,
             seen_text, boundary, env.sb.mismatches());
    fires_model.delete();
    rounds++;
  endtask

  function string offset_text(longint offset);
    return offset < 0 ? $sformatf(" B-%0d", -offset) : $sformatf(" B+%0d", offset);
  endfunction

  // armed at crossing 20 under the old settings, new ones committed at the next boundary B
  task arm_and_commit(bit [31:0] config_value, bit [31:0] repeat_value, bit by_command,
                      output longint boundary);
    at_crossing(20);
    if (by_command) env.write(REG_COMMAND, 32'h1);
    env.write(REG_TP_CONFIG, config_value);
    env.write(REG_TP_REPEAT, repeat_value);
    commit();
    at_crossing(0);
    boundary = seq_now();
  endtask

  // a tp_request strobe sampled `lead` cycles ahead of T0(B), B carrying new settings
  task request_before_commit(bit [31:0] config_value, bit [31:0] repeat_value, int lead,
                             output longint boundary);
    int last = knobs.orbit_length - 1;
    at_crossing(20);
    env.write(REG_TP_CONFIG, config_value);
    env.write(REG_TP_REPEAT, repeat_value);
    commit();
    // a request made on one edge is sampled on the next
    at_crossing(last, 14 - lead);
    env.strobes.request(STROBE_TP);
    at_crossing(0);
    boundary = seq_now();
  endtask
endclass

// The crossing changed at the commit, both ways, armed by COMMAND before it
class eb_test_tp_commit_crossing extends eb_test_tp_commit;
  function new(eb_env env);
    super.new(env, "tp_commit_crossing");
  endfunction

  virtual task body();
    longint b;
    settle(tp_config(0, 20), tp_repeat(1, 0), b);
    arm_and_commit(tp_config(4, 20), tp_repeat(1, 0), 1, b);
    expect_fires("armed with crossing 0, crossing 4 committed", b, '{b + 4});
    arm_and_commit(tp_config(0, 20), tp_repeat(1, 0), 1, b);
    expect_fires("armed with crossing 4, crossing 0 committed", b, '{b});
    // armed by tp_request in mid-orbit
    at_crossing(20);
    env.strobes.request(STROBE_TP);
    arm_and_commit(tp_config(6, 3), tp_repeat(1, 0), 0, b);
    expect_fires("requested with crossing 0, crossing 6 committed", b, '{b + 6});
  endtask
endclass

// The delay alone changed at the commit: the pulse at B books its accept with the new delay,
// and an accept booked before B keeps the old one
class eb_test_tp_commit_delay extends eb_test_tp_commit;
  function new(eb_env env);
    super.new(env, "tp_commit_delay");
    min_events = 3;
  endfunction

  virtual task body();
    longint b;
    longint events;
    settle(tp_config(0, 20), tp_repeat(1, 0), b);
    events = env.sb.stat(STAT_EVENTS);
    arm_and_commit(tp_config(0, 5), tp_repeat(1, 0), 1, b);
    expect_fires("delay 20, delay 5 committed", b, '{b});
    drain();
    require(env.sb.stat(STAT_EVENTS) == events + 1, $sformatf(
            "%0d events from the pulse at B", env.sb.stat(STAT_EVENTS) - events));

    settle(tp_config(5, 2), tp_repeat(1, 0), b);
    arm_and_commit(tp_config(0, 25), tp_repeat(1, 0), 1, b);
    expect_fires("delay 2, delay 25 committed", b, '{b});

    // pulse at crossing 28 with delay 20, so its accept falls after B, where the delay is 3
    settle(tp_config(28, 20), tp_repeat(1, 0), b);
    at_crossing(12);
    env.write(REG_COMMAND, 32'h1);
    at_crossing(29);
    env.write(REG_TP_CONFIG, tp_config(28, 3));
    commit();
    at_crossing(0);
    b = seq_now();
    expect_fires("accept booked before B with delay 20, delay 3 committed", b, '{b - 4});
    drain();
  endtask
endclass

// Count and spacing changed at a commit. A sequence keeps the count it was armed with, and each
// pulse sets the wait to the next one from the spacing at its own crossing.
class eb_test_tp_commit_repeat extends eb_test_tp_commit;
  int command_offsets[int];

  function new(eb_env env);
    super.new(env, "tp_commit_repeat");
    min_events = 5;
  endfunction

  function void push_pulses(ref longint expected[$], longint first, int orbits[$]);
    foreach (orbits[i]) expected.push_back(first + longint'(knobs.orbit_length) * orbits[i]);
  endfunction

  // fires at crossing 6 of orbit k, then a commit at the start of orbit k + 1
  task repeat_round(string what, bit [31:0] old_repeat, bit [31:0] new_repeat, int orbits[$]);
    longint b;
    longint first;
    longint expected[$];
    settle(tp_config(6, 2), old_repeat, b);
    at_crossing(20);
    env.write(REG_COMMAND, 32'h1);
    at_crossing(0);
    first = seq_now() + 6;
    at_crossing(10);
    env.write(REG_TP_REPEAT, new_repeat);
    commit();
    push_pulses(expected, first, orbits);
    expect_fires(what, first, expected, knobs.orbit_length * (orbits[$] + 1));
  endtask

  // tp_request strobe `lead` cycles ahead of T0(B), the count changed at B, spacing 2
  task request_round(int lead, int old_count, int new_count);
    longint b;
    longint expected[$];
    int count = lead <= 1 ? new_count : old_count;
    request_before_commit(tp_config(6, 2), tp_repeat(new_count, 2), lead, b);
    for (int i = 0; i < count; i++) expected.push_back(b + 6 + 2 * i * knobs.orbit_length);
    expect_fires($sformatf("request %0d cycles before T0(B), count %0d, count %0d committed", lead,
                           old_count, new_count), b, expected,
                 2 * knobs.orbit_length * (count - 1) + 20);
  endtask

  // COMMAND.tp posted `lead` cycles ahead of T0(B) with crossing 0, the count changed at B. The
  // handshake edge sets both the first pulse and the count.
  task command_round(int lead, int old_count, int new_count);
    eb_axil_txn write;
    longint b;
    longint t0;
    longint offset;
    longint first;
    longint expected[$];
    int count;
    int last = knobs.orbit_length - 1;
    at_crossing(20);
    env.write(REG_TP_CONFIG, tp_config(0, 2));
    env.write(REG_TP_REPEAT, tp_repeat(new_count, 2));
    commit();
    at_crossing(last, 15 - lead);
    write = env.axil.post_write(REG_COMMAND, 32'h1);
    at_crossing(0);
    b = seq_now();
    t0 = env.cycle;
    while (!write.done) env.wait_cycles(1);
    offset = t0 - write.handshake_cycle;
    command_offsets[int'(offset)] = 1;
    first = offset >= 2 ? b : b + knobs.orbit_length;
    count = offset <= 2 ? new_count : old_count;
    for (int i = 0; i < count; i++) expected.push_back(first + 2 * i * knobs.orbit_length);
    expect_fires($sformatf("COMMAND.tp %0d cycles before T0(B), count %0d, count %0d committed",
                           offset, old_count, new_count), b, expected,
                 2 * knobs.orbit_length * count + 20);
  endtask

  virtual task body();
    longint b;
    int count = 1;
    // the pulse at k waits the old spacing, later ones the new, and the count stays
    repeat_round("count 4 spacing 2, count 2 spacing 3 committed", tp_repeat(4, 2),
                 tp_repeat(2, 3), '{0, 2, 5, 8});
    repeat_round("count 2 spacing 3, count 3 spacing 1 committed", tp_repeat(2, 3),
                 tp_repeat(3, 1), '{0, 3});
    repeat_round("count 3 spacing 1, count 1 committed", tp_repeat(3, 1), tp_repeat(1, 1),
                 '{0, 1, 2});
    // a wait of 4 set before B is kept, the pulse after B waits 1
    repeat_round("count 3 spacing 4, spacing 1 committed", tp_repeat(3, 4), tp_repeat(3, 1),
                 '{0, 4, 5});
    // the pulse in the orbit of B sets a wait of 3
    repeat_round("count 4 spacing 1, spacing 3 committed", tp_repeat(4, 1), tp_repeat(4, 3),
                 '{0, 1, 4, 7});

    // the strobe in T0(B) - 1 arms with the count committed at B, one in T0(B) - 2 with the old
    settle(tp_config(6, 2), tp_repeat(1, 2), b);
    request_round(1, 1, 3);
    request_round(2, 3, 1);
    request_round(2, 1, 3);
    request_round(1, 3, 1);

    // a COMMAND.tp handshake in T0(B) - 2 arms with the new count and fires at B, one in
    // T0(B) - 3 with the old count, one in T0(B) - 1 with the new count an orbit later
    for (int lead = 2; lead <= 9; lead++) begin
      command_round(lead, count, lead % 2 == 0 ? 3 : 1);
      count = lead % 2 == 0 ? 3 : 1;
    end
    require(command_offsets.exists(1) && command_offsets.exists(2) && command_offsets.exists(3),
            "COMMAND.tp handshakes in T0(B) - 1, T0(B) - 2 and T0(B) - 3");
  endtask
endclass

// tp_request in the last cycles before T0(B), with the crossing changed at B
class eb_test_tp_commit_request extends eb_test_tp_commit;
  function new(eb_env env);
    super.new(env, "tp_commit_request");
    min_events = 6;
  endfunction

  virtual task body();
    longint b;
    int lead[] = '{1, 2, 5, 1, 3, 14};
    settle(tp_config(0, 2), tp_repeat(1, 0), b);
    foreach (lead[i]) begin
      // crossings 0 and 3 in turn, so every round changes it
      int target = i % 2 == 0 ? 3 : 0;
      request_before_commit(tp_config(target, 2), tp_repeat(1, 0), lead[i], b);
      expect_fires($sformatf("request %0d cycles before T0(B), crossing %0d committed", lead[i],
                             target), b, '{b + longint'(target)}, 10);
    end
  endtask
endclass

function automatic eb_test_base create_meet_test(string name, eb_env env);
  eb_test_table_addr_meet    table_addr_meet;
  eb_test_spy_addr_meet      spy_addr_meet;
  eb_test_tp_commit_crossing tp_commit_crossing;
  eb_test_tp_commit_delay    tp_commit_delay;
  eb_test_tp_commit_repeat   tp_commit_repeat;
  eb_test_tp_commit_request  tp_commit_request;
  case (name)
    "table_addr_meet": begin
      table_addr_meet = new(env);
      return table_addr_meet;
    end
    "spy_addr_meet": begin
      spy_addr_meet = new(env);
      return spy_addr_meet;
    end
    "tp_commit_crossing": begin
      tp_commit_crossing = new(env);
      return tp_commit_crossing;
    end
    "tp_commit_delay": begin
      tp_commit_delay = new(env);
      return tp_commit_delay;
    end
    "tp_commit_repeat": begin
      tp_commit_repeat = new(env);
      return tp_commit_repeat;
    end
    "tp_commit_request": begin
      tp_commit_request = new(env);
      return tp_commit_request;
    end
    default: return null;
  endcase
endfunction
