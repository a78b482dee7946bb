// Scoreboard: the reference model and the count of every mismatch

class eb_scoreboard;
  chandle      model;
  int          num_slices;
  int          print_limit;
  int          printed;
  int          tb_errors;
  longint      cycle;
  string       first_error;

  // model's answer to the latest read
  int unsigned last_expected;
  int unsigned last_mask;
  int          last_response;

  function new(int num_slices, int print_limit);
    this.num_slices = num_slices;
    this.print_limit = print_limit;
    model = eb_model_new(num_slices);
  endfunction

  function void show(string text);
    if (printed < print_limit) $display("%s", text);
    else if (printed == print_limit) $display("(further messages suppressed)");
    printed++;
  endfunction

  // messages of the latest model call
  function void drain();
    string text;
    if (eb_model_message_length(model) == 0) return;
    text = eb_model_message(model);
    if (first_error == "" && text.substr(0, 7) == "mismatch") first_error = text;
    show($sformatf("model: %s", text.substr(0, text.len() - 2)));
  endfunction

  // a mismatch found by the testbench itself
  function void error(string stimulus, string expected, string seen);
    string text = $sformatf(
        "mismatch @%0d: %s: expected %s seen %s", cycle, stimulus, expected, seen
    );
    tb_errors++;
    if (first_error == "") first_error = text;
    show(text);
  endfunction

  function void note(string text);
    show($sformatf("note @%0d: %s", cycle, text));
  endfunction

  function void step(bit rst_n, int strobes, bit [255:0] lanes);
    cycle++;
    eb_model_cycle(model, int'(rst_n), strobes, lanes);
    drain();
  endfunction

  function bit [1:0] write(bit [15:0] addr, bit [31:0] data, bit [3:0] strb);
    int response = eb_model_write(model, 32'(addr), data, 32'(strb));
    drain();
    return 2'(response);
  endfunction

  // B handshake of the write reported last
  function void write_answered();
    eb_model_write_response(model);
    drain();
  endfunction

  function void read(bit [15:0] addr, longint ar_cycle, bit [31:0] seen, bit [1:0] seen_response);
    int unsigned expected;
    int unsigned mask;
    int response = eb_model_read(model, 32'(addr), ar_cycle, expected, mask);
    drain();
    last_expected = expected;
    last_mask = mask;
    last_response = response;
    if (2'(response) != seen_response)
      error($sformatf("AXI read of 0x%04x", addr), $sformatf("RRESP %0d", response), $sformatf(
            "RRESP %0d", seen_response));
    else if (response == 0 && ((seen ^ expected) & mask) != 0)
      error($sformatf("AXI read of 0x%04x (AR at %0d)", addr, ar_cycle), $sformatf(
            "%08x (checked bits %08x)", expected, mask), $sformatf("%08x", seen));
    if (response == 0) begin
      eb_model_read_value(model, seen);
      drain();
    end
  endfunction

  function void beat(bit [63:0] data, bit last, longint valid_since);
    void'(eb_model_beat(model, data, int'(last), valid_since));
    drain();
  endfunction

  function int mismatches();
    return tb_errors + int'(eb_model_stat(model, STAT_MISMATCHES));
  endfunction

  function longint stat(int which);
    return eb_model_stat(model, which);
  endfunction

  function void finish();
    void'(eb_model_finish(model));
    drain();
  endfunction
endclass
