// Functional coverage of the test plan

class eb_coverage;
  // event
  int event_window;
  int event_pre;
  int event_zs;
  int event_overflow;
  int event_data_lost;
  int event_accept_lost;
  int event_test_pulse;
  int event_beats_class;
  int event_kind;

  // compressed events
  int comp_option;
  int comp_window;
  int comp_zs;
  int comp_tie;

  // frame
  int frame_commit;
  int frame_empty;
  int frame_test_pulse;
  int frame_any_id;
  int frame_any_saturated;
  int frame_any_masked;

  // lanes and injected errors
  int lane_skew;
  int parity_channel;
  int parity_position;

  // AXI4-Lite
  int axil_write;
  int axil_response;
  int axil_region;

  covergroup event_cg;
    window: coverpoint event_window {bins w[] = {[1 : 7]};}
    pre: coverpoint event_pre {bins p[] = {[0 : 6]};}
    zs: coverpoint event_zs {bins off = {0}; bins on = {1};}
    overflow: coverpoint event_overflow {bins overflow = {1};}
    data_lost: coverpoint event_data_lost {bins data_lost = {1};}
    accept_lost: coverpoint event_accept_lost {bins accept_lost = {1};}
    test_pulse: coverpoint event_test_pulse {bins test_pulse = {1};}
    size: coverpoint event_beats_class {
      bins empty = {0}; bins short_event = {1}; bins long_event = {2};
    }
    window_zs: cross window, zs;
    // {overflow, data lost, test pulse}. An overflow event is never copied,
    // so it never has data lost.
    kind: coverpoint event_kind {
      bins physics = {3'b000};
      bins test_pulse = {3'b001};
      bins data_lost = {3'b010};
      bins data_lost_test_pulse = {3'b011};
      bins overflow = {3'b100};
      bins overflow_test_pulse = {3'b101};
    }
  endgroup

  covergroup comp_option_cg;
    chosen: coverpoint comp_option {bins k[] = {[0 : 13]}; bins verbatim = {15};}
  endgroup

  // compressed events with records
  covergroup comp_event_cg;
    window: coverpoint comp_window {bins w[] = {[1 : 7]};}
    zs: coverpoint comp_zs {bins off = {0}; bins on = {1};}
    tie: coverpoint comp_tie {bins tie = {1};}
    window_zs: cross window, zs;
  endgroup

  covergroup frame_cg;
    commit: coverpoint frame_commit {bins commit = {1};}
    empty: coverpoint frame_empty {bins empty = {1};}
    test_pulse: coverpoint frame_test_pulse {bins test_pulse = {1};}
    any_id: coverpoint frame_any_id {bins id = {1};}
    any_saturated: coverpoint frame_any_saturated {bins saturated = {1};}
    any_masked: coverpoint frame_any_masked {bins masked = {1};}
  endgroup

  covergroup lane_cg;
    skew: coverpoint lane_skew {bins s[] = {[0 : 14]};}
  endgroup

  covergroup parity_cg;
    channel: coverpoint parity_channel {bins c[] = {[0 : 14]};}
    // positions -3 to 3, offset because Verilator makes no bins of a negative range
    position: coverpoint parity_position + 3 {bins p[] = {[0 : 6]};}
  endgroup

  covergroup axil_cg;
    write: coverpoint axil_write {bins read = {0}; bins write = {1};}
    response: coverpoint axil_response {bins okay = {0}; bins slverr = {2};}
    region: coverpoint axil_region {
      bins global_register = {0};
      bins pattern = {1};
      bins rate = {2};
      bins channel = {3};
      bins lane = {4};
      bins unmapped = {5};
    }
    write_response: cross write, response;
  endgroup

  function new();
    event_cg  = new;
    comp_option_cg = new;
    comp_event_cg  = new;
    frame_cg  = new;
    lane_cg   = new;
    parity_cg = new;
    axil_cg   = new;
  endfunction

  function void sample_event(bit [63:0] header1, int beats);
    event_window = int'(header1[55:53]);
    event_pre = int'(header1[52:50]);
    event_zs = int'(header1[49]);
    event_overflow = int'(header1[32]);
    event_data_lost = int'(header1[33]);
    event_accept_lost = int'(header1[34]);
    event_test_pulse = int'(header1[35]);
    event_beats_class = beats <= 3 ? 0 : beats < 64 ? 1 : 2;
    event_kind = int'({header1[32], header1[33], header1[35]});
    event_cg.sample();
  endfunction

  // options is the set of option values of the event's records, bit k for option k
  function void sample_compressed(bit [63:0] header1, int options, int ties);
    if (!header1[48] || options == 0) return;
    for (int k = 0; k < 16; k++) begin
      if (!options[k]) continue;
      comp_option = k;
      comp_option_cg.sample();
    end
    comp_window = int'(header1[55:53]);
    comp_zs = int'(header1[49]);
    comp_tie = int'(ties > 0);
    comp_event_cg.sample();
  endfunction

  function void sample_frame(bit [15:0] header, bit [7:0] tower_flags);
    frame_commit = int'(header[0]);
    frame_empty = int'(header[1]);
    frame_test_pulse = int'(header[2]);
    frame_any_id = int'(tower_flags[5]);
    frame_any_saturated = int'(tower_flags[6]);
    frame_any_masked = int'(tower_flags[7]);
    frame_cg.sample();
  endfunction

  function void sample_lane(int skew);
    lane_skew = skew;
    lane_cg.sample();
  endfunction

  function void sample_parity(int channel, int position);
    parity_channel  = channel;
    parity_position = position;
    parity_cg.sample();
  endfunction

  function void sample_axil(bit write, bit [1:0] response, bit [15:0] addr);
    axil_write = int'(write);
    axil_response = int'(response);
    axil_region = addr < 16'h1000 ? 0 : addr < 16'h3000 ? 1 : addr < 16'h4000 ? 2 :
        addr[9:6] != 4'hF ? 3 : 4;
    if (response != 0) axil_region = 5;
    axil_cg.sample();
  endfunction
endclass
