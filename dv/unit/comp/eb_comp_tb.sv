// Compressed records: eb_comp_encoder and eb_comp_pack against a reference coder
`include "eb_defs.vh"

module eb_comp_tb;

  localparam int STAGES = `EB_COMP_STAGES;
  localparam int CODE_W = `EB_COMP_CODE_W;
  localparam int BEAT_W = `EB_AXIS_W;
  localparam int HALVES = `EB_COMP_WORDS;
  localparam int EVENTS = 3000;
  localparam int MAX_ERRORS = 20;
  localparam int RAW_MAX = 16383;

  localparam int MODE_RANDOM = 0;
  localparam int MODE_SMOOTH = 1;
  localparam int MODE_FLAT = 2;
  localparam int MODE_SATURATED = 3;
  localparam int MODE_EXTREME = 4;
  localparam int MODE_SMALL = 5;
  localparam int MODE_VERBATIM = 6;
  localparam int MODES = 7;

  // ---------------------------------------------------------------------------
  // DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  logic go = 1'b1;
  logic advance;
  logic in_valid = 1'b0;
  logic [`EB_COMP_CHANNEL_W-1:0] in_channel = '0;
  logic [`EB_WINDOW_W-1:0] in_window = 3'd1;
  logic in_zs = 1'b0;
  logic [`EB_COMP_WORDS_W-1:0] in_words = '0;
  logic out_valid;
  logic [CODE_W-1:0] out_code;
  logic [`EB_COMP_LENGTH_W-1:0] out_length;
  logic out_busy;

  logic code_valid;
  logic hold;
  logic flush = 1'b0;
  logic beat_valid;
  logic [BEAT_W-1:0] beat_data;
  logic beat_ready = 1'b1;
  logic beat_room = 1'b0;
  logic empty;

  // Random advance stalls are made by gating the packer's take with the same
  // bit, so that the encoder output leaves exactly when the pipeline moves.
  assign advance = !hold && go;
  assign code_valid = out_valid && go;

  eb_comp_encoder u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (advance),
      .in_valid  (in_valid),
      .in_channel(in_channel),
      .in_window (in_window),
      .in_zs     (in_zs),
      .in_words  (in_words),
      .out_valid (out_valid),
      .out_code  (out_code),
      .out_length(out_length),
      .out_busy  (out_busy)
  );

  eb_comp_pack u_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code       (out_code),
      .code_length(out_length),
      .hold       (hold),
      .flush      (flush),
      .beat_valid (beat_valid),
      .beat_data  (beat_data),
      .beat_ready (beat_ready),
      .beat_room  (beat_room),
      .empty      (empty)
  );

  // ---------------------------------------------------------------------------
  // reference coder, from the record code of the interface

  typedef struct {
    logic [CODE_W-1:0] code;
    int length;
    int option;
    int tied;
    bit rice_verbatim_tie;
  } coded_t;

  bit code_bits  [$];
  int errors = 0;

  function automatic void put_bits(int value, int width);
    for (int b = width - 1; b >= 0; b--) begin
      code_bits.push_back(value[b]);
    end
  endfunction

  function automatic coded_t ref_encode(int window, bit zs, int channel, logic [15:0] half[HALVES]);
    coded_t result;
    int x[7];
    int m[7];
    int length[16];
    bit flag;
    bit result_bit;
    int best;

    flag = 1'b0;
    for (int j = 0; j < window; j++) begin
      x[j] = int'(half[j][13:0]);
      flag |= half[j][15] | half[j][14];
    end
    result_bit = (half[window] != 16'h0000);
    for (int j = 1; j < window; j++) begin
      int d = x[j] - x[j-1];
      m[j] = (d >= 0) ? 2 * d : -2 * d - 1;
    end

    for (int k = 0; k <= 13; k++) begin
      length[k] = 8 * zs + 4 + 1 + 2 * window * flag + 14 + 1 + 16 * result_bit;
      for (int j = 1; j < window; j++) begin
        length[k] += (m[j] >> k) + 1 + k;
      end
    end
    length[14] = 1 << 30;
    length[15] = 8 * zs + 4 + 16 * (window + 1);

    best = 0;
    for (int option = 1; option < 16; option++) begin
      if (length[option] < length[best]) best = option;
    end
    result.option = best;
    result.tied   = 0;
    for (int option = 0; option < 16; option++) begin
      if (length[option] == length[best]) result.tied++;
    end
    result.rice_verbatim_tie = (best != 15) && (length[15] == length[best]);

    code_bits.delete();
    if (zs) put_bits(channel, 8);
    put_bits(best, 4);
    if (best == 15) begin
      for (int j = 0; j <= window; j++) put_bits(int'(half[j]), 16);
    end else begin
      put_bits(int'(flag), 1);
      if (flag) begin
        for (int j = 0; j < window; j++) put_bits(int'(half[j][15:14]), 2);
      end
      put_bits(x[0], 14);
      for (int j = 1; j < window; j++) begin
        for (int q = m[j] >> best; q > 0; q--) code_bits.push_back(1'b0);
        code_bits.push_back(1'b1);
        put_bits(m[j], best);
      end
      put_bits(int'(result_bit), 1);
      if (result_bit) put_bits(int'(half[window]), 16);
    end

    result.length = code_bits.size();
    if (result.length != length[best]) begin
      $display("ERROR eb_comp_tb: reference code of %0d bits, its length rule gives %0d",
               result.length, length[best]);
      errors++;
    end
    result.code = '0;
    for (int b = 0; b < result.length; b++) result.code[CODE_W-1-b] = code_bits[b];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // records

  logic [15:0] rec_half[HALVES];
  int rec_window;
  bit rec_zs;
  int rec_channel;

  function automatic int clamp_raw(int value);
    return (value < 0) ? 0 : (value > RAW_MAX) ? RAW_MAX : value;
  endfunction

  function automatic void make_record(int mode, int window, bit zs);
    int x;
    int scale;
    int step;

    rec_window = window;
    rec_zs = zs;
    rec_channel = $urandom_range(255);
    for (int j = 0; j < HALVES; j++) rec_half[j] = 16'($urandom);

    scale = $urandom_range(14);
    x = $urandom_range(RAW_MAX);
    for (int j = 0; j < window; j++) begin
      case (mode)
        MODE_SMOOTH, MODE_SMALL: begin
          if (j > 0) begin
            step = (mode == MODE_SMALL) ? $urandom_range(2) : $urandom_range((1 << scale) - 1);
            if (x + step > RAW_MAX || (x - step >= 0 && $urandom_range(1) == 1)) step = -step;
            x = clamp_raw(x + step);
          end
          rec_half[j][13:0] = 14'(x);
        end
        MODE_FLAT: rec_half[j][13:0] = (j == 0) ? 14'(x) : rec_half[0][13:0];
        MODE_SATURATED: rec_half[j][13:0] = ($urandom_range(3) != 0) ? 14'(RAW_MAX) : 14'(x);
        MODE_EXTREME, MODE_VERBATIM: rec_half[j][13:0] = ((j + x) % 2 == 0) ? 14'd0 : 14'(RAW_MAX);
        default: ;
      endcase
      if (mode == MODE_VERBATIM) begin
        rec_half[j][15:14] = 2'b10;
      end else if (mode != MODE_RANDOM && $urandom_range(3) != 0) begin
        rec_half[j][15:14] = 2'b00;
      end
    end

    // result word, left zero in about half of the structured records
    if (mode == MODE_VERBATIM) begin
      rec_half[window] = 16'h0401;
    end else if (mode != MODE_RANDOM && $urandom_range(1) == 0) begin
      rec_half[window] = 16'h0000;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // expected codes and stream

  typedef struct {
    coded_t coded;
    longint taken_at;
  } expected_t;

  expected_t expected[$];
  bit stream_bits[$];
  longint advances = 0;
  longint cycles = 0;
  bit last_taken = 1'b0;
  bit beat_held = 1'b0;
  logic [BEAT_W-1:0] beat_held_data;
  int records = 0;
  int beats = 0;
  int max_inside = 0;
  int stalls = 0;

  // coverage of the records sent
  int seen_window[2][8];
  int seen_option[16];
  int seen_ties = 0;
  int seen_rice_verbatim_ties = 0;
  int seen_flags = 0;
  int seen_saturated = 0;
  int seen_largest_rise = 0;
  int seen_largest_fall = 0;
  int seen_longest = 0;

  function automatic void count_record(coded_t coded);
    bit flag = 1'b0;
    bit saturated = 1'b0;
    seen_window[rec_zs][rec_window]++;
    seen_option[coded.option]++;
    if (coded.tied > 1) seen_ties++;
    if (coded.rice_verbatim_tie) seen_rice_verbatim_ties++;
    if (coded.length == CODE_W) seen_longest++;
    for (int j = 0; j < rec_window; j++) begin
      flag |= rec_half[j][15] | rec_half[j][14];
      saturated |= (rec_half[j][13:0] == 14'(RAW_MAX));
      if (j > 0 && int'(rec_half[j][13:0]) - int'(rec_half[j-1][13:0]) == RAW_MAX)
        seen_largest_rise++;
      if (j > 0 && int'(rec_half[j-1][13:0]) - int'(rec_half[j][13:0]) == RAW_MAX)
        seen_largest_fall++;
    end
    if (flag) seen_flags++;
    if (saturated) seen_saturated++;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $display("ERROR eb_comp_tb: cycle %0d: %s", cycles, text);
  endfunction

  always @(posedge clk) begin
    cycles++;
    last_taken = 1'b0;
    if (rst_n) begin
      // encoder output, exactly STAGES advances after the take
      if (out_busy != (expected.size() > 0)) begin
        fail($sformatf("busy %0d with %0d records inside", out_busy, expected.size()));
      end
      if (out_valid) begin
        if (expected.size() == 0) begin
          fail("code with no record inside the encoder");
        end else begin
          if (advances != expected[0].taken_at + longint'(STAGES)) begin
            fail($sformatf("code after %0d advances", advances - expected[0].taken_at));
          end
          if (int'(out_length) != expected[0].coded.length || out_code !== expected[0].coded.code) begin
            fail($sformatf(
                 "code %0d bits %h, expected option %0d, %0d bits %h",
                 out_length,
                 out_code,
                 expected[0].coded.option,
                 expected[0].coded.length,
                 expected[0].coded.code
                 ));
          end
          if (advance) void'(expected.pop_front());
        end
      end else if (expected.size() > 0 && advances >= expected[0].taken_at + longint'(STAGES)) begin
        fail("code missing");
      end

      // beats against the concatenated reference codes
      if (beat_held && !(beat_valid && beat_data == beat_held_data)) begin
        fail("beat changed before it was taken");
      end
      beat_held = beat_valid && !beat_ready;
      beat_held_data = beat_data;
      if (beat_valid && beat_ready) begin
        logic [BEAT_W-1:0] beat_expected;
        beats++;
        if (stream_bits.size() < BEAT_W) begin
          fail($sformatf("beat %h with %0d bits due", beat_data, stream_bits.size()));
          stream_bits.delete();
        end else begin
          for (int b = 0; b < BEAT_W; b++) beat_expected[BEAT_W-1-b] = stream_bits.pop_front();
          if (beat_data !== beat_expected) begin
            fail($sformatf("beat %h, expected %h", beat_data, beat_expected));
          end
        end
      end

      // record taken
      if (in_valid && advance) begin
        expected_t entry;
        entry.coded = ref_encode(rec_window, rec_zs, rec_channel, rec_half);
        entry.taken_at = advances;
        expected.push_back(entry);
        for (int b = 0; b < entry.coded.length; b++) begin
          stream_bits.push_back(entry.coded.code[CODE_W-1-b]);
        end
        count_record(entry.coded);
        records++;
        last_taken = 1'b1;
      end
      if (in_valid && !advance) stalls++;
      if (expected.size() > max_inside) max_inside = expected.size();
      if (advance) advances++;
    end
  end

  // ---------------------------------------------------------------------------
  // stalls

  // beat_room promises beat_ready in the next cycle, as the stream FIFO does.
  // A promise is always kept, so a block of beat_ready starts only after the
  // last one, and no room is given while a block runs.
  int go_percent = 100;
  int ready_percent = 100;
  int room_percent = 50;
  int ready_blocked = 0;

  always @(negedge clk) begin
    go <= ($urandom_range(99) < go_percent);
    if (beat_room) begin
      beat_ready <= 1'b1;
    end else if (ready_blocked > 0) begin
      ready_blocked--;
      beat_ready <= 1'b0;
    end else begin
      beat_ready <= ($urandom_range(99) < ready_percent);
    end
    beat_room <= (ready_blocked == 0) && ($urandom_range(99) < room_percent);
  end

  // ---------------------------------------------------------------------------
  // stimulus

  // Called at a falling edge, and returns at the one after the take with the
  // record still driven, so that records can follow back to back.
  task automatic send_record();
    in_valid   = 1'b1;
    in_channel = rec_channel[7:0];
    in_window  = rec_window[2:0];
    in_zs      = rec_zs;
    for (int j = 0; j < HALVES; j++) in_words[127-16*j-:16] = rec_half[j];
    do @(negedge clk); while (!last_taken);
  endtask

  task automatic pause(int count);
    in_valid = 1'b0;
    in_words = {4{32'($urandom)}};
    repeat (count) @(negedge clk);
  endtask

  // A record whose code is at most one beat long: small steps, no flags and
  // no result word.
  function automatic void make_short_record(int window);
    make_record(MODE_SMALL, window, 1'b0);
    for (int j = 0; j < window; j++) rec_half[j][15:14] = 2'b00;
    rec_half[window] = 16'h0000;
  endfunction

  task automatic end_event(int extra);
    int timeout = 0;
    pause(0);
    while (out_busy) @(negedge clk);
    while (stream_bits.size() % BEAT_W != 0) stream_bits.push_back(1'b0);
    flush = 1'b1;
    while (!empty && timeout < 10000) begin
      @(negedge clk);
      timeout++;
    end
    repeat (extra) @(negedge clk);
    flush = 1'b0;
    if (!empty) fail("flush left bits in the packer");
    if (stream_bits.size() != 0)
      fail($sformatf("%0d bits of the event never left", stream_bits.size()));
  endtask

  initial begin
    coded_t example;
    int count;
    longint start_cycle;
    int start_beat;
    int mode;
    int window;
    bit zs;
    bit mixed;
    string line;

    // worked example of the interface: option 1, 42 bits, beat 0x25100505C1000000
    rec_half = '{16'd40, 16'd42, 16'd41, 16'd41, 16'd45, 16'd0, 16'hdead, 16'hbeef};
    example  = ref_encode(5, 1'b1, 37, rec_half);
    if (example.option != 1 || example.length != 42 ||
        example.code[CODE_W-1-:BEAT_W] != 64'h25100505C1000000) begin
      fail($sformatf(
           "reference gives option %0d, %0d bits %h for the worked example",
           example.option,
           example.length,
           example.code
           ));
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    rec_window  = 5;
    rec_zs      = 1'b1;
    rec_channel = 37;
    send_record();
    end_event(2);
    if (beats != 1) fail($sformatf("worked example left in %0d beats", beats));

    // design review case: 11 verbatim records of 100 bits behind a stalled port
    ready_blocked = 200;
    for (int r = 0; r < 14; r++) begin
      make_record(MODE_VERBATIM, 5, 1'b0);
      send_record();
    end
    end_event(0);
    if (max_inside < 9) fail($sformatf("at most %0d records were inside the encoder", max_inside));

    // rate with beat_ready and beat_room always high: short codes are taken
    // one per cycle, and long ones leave a beat in every cycle
    ready_percent = 100;
    room_percent  = 100;
    repeat (4) @(negedge clk);
    stalls = 0;
    for (int r = 0; r < 200; r++) begin
      make_short_record(7);
      send_record();
    end
    end_event(0);
    $display("eb_comp_tb: 200 short codes with %0d stalls", stalls);
    if (stalls != 0) fail($sformatf("%0d stalls in a stream of short codes", stalls));

    start_cycle = cycles;
    start_beat  = beats;
    for (int r = 0; r < 100; r++) begin
      make_record(MODE_VERBATIM, 7, 1'b1);
      send_record();
    end
    end_event(0);
    count = int'(cycles - start_cycle);
    $display("eb_comp_tb: 100 codes of 140 bits in %0d beats and %0d cycles", beats - start_beat,
             count);
    if (count > beats - start_beat + STAGES + 8) begin
      fail($sformatf("%0d beats took %0d cycles", beats - start_beat, count));
    end

    for (int event_number = 0; event_number < EVENTS; event_number++) begin
      go_percent = (event_number % 4 == 0) ? 100 : $urandom_range(20, 100);
      ready_percent = (event_number % 5 == 0) ? 100 : $urandom_range(5, 100);
      room_percent = (event_number % 5 == 0) ? 100 : $urandom_range(0, 100);
      if (event_number % 37 == 0) ready_blocked = $urandom_range(50, 300);
      count = (event_number % 11 == 0) ? 0 : $urandom_range(1, 16);
      window = $urandom_range(1, 7);
      zs = 1'($urandom_range(1));
      mixed = (event_number % 3 == 0);
      for (int r = 0; r < count; r++) begin
        mode = $urandom_range(MODES - 1);
        make_record(mode, mixed ? $urandom_range(1, 7) : window, mixed ? 1'($urandom_range(1
                    )) : zs);
        send_record();
        if ($urandom_range(3) == 0) pause($urandom_range(4));
      end
      end_event($urandom_range(3));
    end

    $display("eb_comp_tb: %0d records, %0d beats, %0d cycles, up to %0d records inside the encoder",
             records, beats, cycles, max_inside);
    line = "eb_comp_tb: records of option 0 to 13:";
    for (int option = 0; option < 14; option++) begin
      line = {line, $sformatf(" %0d", seen_option[option])};
    end
    $display("%s, verbatim %0d", line, seen_option[15]);
    $display(
        "eb_comp_tb: %0d ties, %0d Rice-verbatim ties, %0d flagged, %0d saturated, %0d rises and %0d falls of 16383, %0d of 140 bits",
        seen_ties, seen_rice_verbatim_ties, seen_flags, seen_saturated, seen_largest_rise,
        seen_largest_fall, seen_longest);

    for (int z = 0; z < 2; z++) begin
      for (int w = 1; w < 8; w++) begin
        if (seen_window[z][w] == 0) fail($sformatf("no record with W = %0d and zs = %0d", w, z));
      end
    end
    for (int option = 0; option < 16; option++) begin
      if (option != 14 && seen_option[option] == 0)
        fail($sformatf("option %0d never sent", option));
    end
    if (seen_ties == 0) fail("no tie at the shortest length");
    if (seen_rice_verbatim_ties == 0) fail("no tie between a Rice option and verbatim");
    if (seen_flags == 0 || seen_saturated == 0) fail("no flagged or no saturated record");
    if (seen_largest_rise == 0 || seen_largest_fall == 0) fail("no difference of +16383 or -16383");
    if (seen_longest == 0) fail("no record of 140 bits");

    if (errors != 0) $fatal(1, "FAIL eb_comp_tb: %0d errors", errors);
    $display("PASS eb_comp_tb");
    $finish;
  end

endmodule
