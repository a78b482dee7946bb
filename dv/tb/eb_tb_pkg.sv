// Eyebright-PPR top-level testbench classes
package eb_tb_pkg;

  // Reference model
  import "DPI-C" function chandle eb_model_new(int num_slices);
  import "DPI-C" function void eb_model_free(chandle m);
  import "DPI-C" function void eb_model_set_option(
    chandle m,
    int option,
    int value
  );
  import "DPI-C" function void eb_model_cycle(
    chandle m,
    int rst_n,
    int strobes,
    input bit [255:0] lanes
  );
  import "DPI-C" function int eb_model_write(
    chandle m,
    int unsigned addr,
    int unsigned data,
    int unsigned strb
  );
  import "DPI-C" function void eb_model_write_response(chandle m);
  import "DPI-C" function int eb_model_read(
    chandle m,
    int unsigned addr,
    longint unsigned ar_cycle,
    output int unsigned data,
    output int unsigned check_mask
  );
  import "DPI-C" function int eb_model_lanes(
    chandle m,
    output bit [191:0] tower,
    output bit [63:0] jet,
    output int sof
  );
  import "DPI-C" function int eb_model_object_lanes(
    chandle m,
    output bit [63:0] object
  );
  import "DPI-C" function int eb_model_tp_fire(chandle m);
  import "DPI-C" function int eb_model_busy_required(chandle m);
  import "DPI-C" function int eb_model_busy(chandle m);
  import "DPI-C" function longint eb_model_busy_fall(chandle m);
  import "DPI-C" function longint eb_model_busy_crossing(chandle m);
  import "DPI-C" function int eb_model_irq(chandle m);
  import "DPI-C" function int eb_model_in_reset(chandle m);
  import "DPI-C" function int eb_model_ports_closed(chandle m);
  import "DPI-C" function int eb_model_beat(
    chandle m,
    longint unsigned data,
    int last,
    longint unsigned valid_since
  );
  import "DPI-C" function int eb_model_events_pending(chandle m);
  import "DPI-C" function int eb_model_event_options(chandle m);
  import "DPI-C" function int eb_model_event_ties(chandle m);
  import "DPI-C" function int eb_model_finish(chandle m);
  import "DPI-C" function string eb_model_message(chandle m);
  import "DPI-C" function int eb_model_message_length(chandle m);
  import "DPI-C" function longint eb_model_stat(
    chandle m,
    int which
  );
  import "DPI-C" function int eb_model_phase(chandle m);
  import "DPI-C" function int eb_model_crossing(chandle m);
  import "DPI-C" function longint eb_model_seq(chandle m);
  import "DPI-C" function int eb_model_synchronized(chandle m);
  import "DPI-C" function int eb_model_lane_state(
    chandle m,
    int lane
  );
  import "DPI-C" function int eb_model_orbit_length(chandle m);
  import "DPI-C" function longint eb_model_t0(
    chandle m,
    longint seq
  );
  import "DPI-C" function longint eb_model_pattern_free(chandle m);
  import "DPI-C" function int eb_model_channel_flag(
    chandle m,
    int channel
  );
  import "DPI-C" function int eb_model_result(
    chandle m,
    longint seq,
    int channel
  );
  import "DPI-C" function int eb_model_sample(
    chandle m,
    longint seq,
    int channel
  );
  import "DPI-C" function int eb_model_crossing_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_valid_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_position_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_set_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_settled_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_jet_element(
    chandle m,
    longint seq,
    int element
  );
  import "DPI-C" function int eb_model_seed_threshold_of(
    chandle m,
    longint seq
  );
  import "DPI-C" function int eb_model_object_count(
    chandle m,
    longint seq,
    int column
  );
  import "DPI-C" function int eb_model_object_slot(
    chandle m,
    longint seq,
    int column,
    int slot
  );

  localparam int STROBE_BCR = 1;
  localparam int STROBE_ECR = 2;
  localparam int STROBE_L1A = 4;
  localparam int STROBE_TP = 8;

  localparam int OPT_CLEAR_OFFSET = 1;
  localparam int OPT_VERBOSE = 2;
  localparam int OPT_STALL = 3;

  localparam int STAT_MISMATCHES = 0;
  localparam int STAT_EVENTS = 1;
  localparam int STAT_EVENTS_OVERFLOW = 2;
  localparam int STAT_EVENTS_DATA_LOST = 3;
  localparam int STAT_ACCEPTS_LOST = 4;
  localparam int STAT_AMBIGUOUS = 5;
  localparam int STAT_COMMITS = 6;
  localparam int STAT_ACCEPTS = 7;
  localparam int STAT_WRITES = 8;
  localparam int STAT_READS = 9;
  localparam int STAT_IDS = 10;
  localparam int STAT_LANE_ERRORS = 11;
  localparam int STAT_PARITY_ERRORS = 12;
  localparam int STAT_SET_EVENTS = 13;  // 13 to 15 for sets 1 to 3
  localparam int STAT_OBJECTS = 16;
  localparam int STAT_COMP_EVENTS = 17;
  localparam int STAT_COMP_RECORDS = 18;
  localparam int STAT_COMP_BITS = 19;
  localparam int STAT_COMP_BEATS = 20;
  localparam int STAT_COMP_PLAIN_BEATS = 21;
  localparam int STAT_COMP_TIES = 22;
  localparam int STAT_COMP_VERBATIM = 23;

  localparam int STICKY_LEARN_DISCARD = 7;
  localparam int BUNCH_APPLY = 0;
  localparam int BUNCH_INSTALL = 1;
  localparam int BUNCH_INSTALLED = 8;
  localparam int TABLE_INCREMENT = 31;

  // Register map
  localparam bit [15:0] REG_ID = 16'h0000;
  localparam bit [15:0] REG_COMMIT = 16'h0004;
  localparam bit [15:0] REG_STATUS = 16'h0008;
  localparam bit [15:0] REG_STICKY = 16'h000C;
  localparam bit [15:0] REG_IRQ_ENABLE = 16'h0010;
  localparam bit [15:0] REG_COMMAND = 16'h0014;
  localparam bit [15:0] REG_ORBIT_COUNT = 16'h0018;
  localparam bit [15:0] REG_EVENT_NUMBER = 16'h001C;
  localparam bit [15:0] REG_OVERFLOW_COUNT = 16'h0020;
  localparam bit [15:0] REG_DATA_LOST_COUNT = 16'h0024;
  localparam bit [15:0] REG_EVENT_COUNT = 16'h0028;
  localparam bit [15:0] REG_ORBIT_LENGTH = 16'h0040;
  localparam bit [15:0] REG_VETO = 16'h0044;
  localparam bit [15:0] REG_SAT_CODE = 16'h0048;
  localparam bit [15:0] REG_DECISION_TABLE = 16'h004C;
  localparam bit [15:0] REG_READOUT_CONFIG = 16'h0050;
  localparam bit [15:0] REG_BUSY_CONFIG = 16'h0054;
  localparam bit [15:0] REG_TP_CONFIG = 16'h0058;
  localparam bit [15:0] REG_TP_REPEAT = 16'h005C;
  localparam bit [15:0] REG_RATE_CONFIG = 16'h0060;
  localparam bit [15:0] REG_SPY_CONFIG = 16'h0064;
  localparam bit [15:0] REG_PLAYBACK_CONFIG = 16'h0068;
  localparam bit [15:0] REG_LOST_COUNT = 16'h002C;
  localparam bit [15:0] REG_LEARN_CONFIG = 16'h0070;
  localparam bit [15:0] REG_LEARN_STATUS = 16'h0074;
  localparam bit [15:0] REG_INSTALL_COUNT = 16'h0078;
  localparam bit [15:0] REG_DISCARD_COUNT = 16'h007C;
  localparam bit [15:0] REG_TABLE_ADDR = 16'h0080;
  localparam bit [15:0] REG_TABLE_DATA = 16'h0084;
  localparam bit [15:0] REG_SET_LIMITS = 16'h0088;
  localparam bit [15:0] REG_SEED_THRESHOLD = 16'h0090;
  localparam bit [15:0] REG_LEARN_MASK = 16'h00A0;
  localparam bit [15:0] REG_BUNCH_PATTERN = 16'h1000;
  localparam bit [15:0] REG_RATE = 16'h3000;

  localparam int WORD_ALIGN = 0;
  localparam int WORD_PED_CONFIG = 1;
  localparam int WORD_PED_LOAD = 2;
  localparam int WORD_PED_VALUE = 3;
  localparam int WORD_PED_AVERAGE = 4;
  localparam int WORD_COEF01 = 5;
  localparam int WORD_COEF23 = 6;
  localparam int WORD_COEF4 = 7;
  localparam int WORD_PEAK_THR = 8;
  localparam int WORD_SAT_THR = 9;
  localparam int WORD_RANGE_THR = 10;
  localparam int WORD_CAL = 11;
  localparam int WORD_NOISE_CUT = 12;
  localparam int WORD_ZS_THR = 13;
  localparam int WORD_BUNCH = 14;
  localparam int WORD_CH_STATUS = 15;

  localparam int WORD_LANE_STATUS = 0;
  localparam int WORD_LANE_ERRORS = 1;
  localparam int WORD_LANE_STICKY = 2;
  localparam int WORD_SPY_ADDR = 4;
  localparam int WORD_SPY_DATA = 5;
  localparam int WORD_PLAYBACK_ADDR = 6;
  localparam int WORD_PLAYBACK_DATA = 7;

  function automatic bit [15:0] channel_address(int g, int word);
    return 16'h4000 + 16'(16'h400 * (g / 15) + 16'h40 * (g % 15) + 4 * word);
  endfunction

  // word w (0 COEF01, 1 COEF23, 2 COEF4) of set k (1 to 3) of global channel g
  function automatic bit [15:0] set_address(int g, int k, int word);
    return 16'h8000 + 16'(16'h400 * (g / 15) + 16'h40 * (g % 15) + 16'h10 * k + 4 * word);
  endfunction

  function automatic bit [15:0] lane_address(int s, int word);
    return 16'h4000 + 16'(16'h400 * s + 16'h40 * 15 + 4 * word);
  endfunction

  `include "eb_tb_knobs.svh"
  `include "eb_tb_status.svh"
  `include "eb_tb_frontend.svh"
  `include "eb_tb_scoreboard.svh"
  `include "eb_tb_coverage.svh"
  `include "eb_tb_agents.svh"
  `include "eb_tb_env.svh"
  `include "eb_tb_tests.svh"
  `include "eb_tb_tests_overflow.svh"
  `include "eb_tb_sets.svh"
  `include "eb_tb_targets.svh"
  `include "eb_tb_tests_status.svh"
  `include "eb_tb_tests_cover.svh"
  `include "eb_tb_tests_reset.svh"
  `include "eb_tb_tests_commit_bcr.svh"
  `include "eb_tb_tests_clear.svh"
  `include "eb_tb_tests_bunch.svh"
  `include "eb_tb_tests_sets.svh"
  `include "eb_tb_tests_sets_learn.svh"
  `include "eb_tb_tests_first_bcr.svh"
  `include "eb_tb_tests_oversampled.svh"
  `include "eb_tb_tests_os_modes.svh"
  `include "eb_tb_tests_os_review.svh"
  `include "eb_tb_tests_cluster.svh"
  `include "eb_tb_tests_lost_first.svh"
  `include "eb_tb_tests_busy_reset.svh"
  `include "eb_tb_tests_reset_one.svh"
  `include "eb_tb_tests_compress.svh"
  `include "eb_tb_tests_meet.svh"

endpackage
