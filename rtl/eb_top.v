// Eyebright-PPR top level. The timing unit makes the tag of the current cycle
// and the tag chain carries it past every stage. The slices run in lockstep in
// eb_slice_array and hand their sample words to the readout and their results
// to the sums, the framing, the readout and the rate meters, and eb_cluster
// seeds trigger objects from the jet elements of the sums. The register block
// reaches the slices over one configuration bus, and the learning engine of the
// bunch-position correction sends its install writes to all of them. rst_n
// drives only the reset tree, and the transfer ports stay closed while the
// reset passes through it.
`include "eb_defs.vh"

module eb_top #(
    parameter NUM_SLICES = 16
) (
    input  wire                                 clk,
    input  wire                                 rst_n,
    input  wire [    NUM_SLICES*`EB_LANE_W-1:0] s_lane_data,
    input  wire                                 bcr_strobe,
    input  wire                                 ecr_strobe,
    input  wire                                 l1a_strobe,
    input  wire                                 tp_request,
    output wire                                 tp_fire,
    output wire [3*NUM_SLICES/4*`EB_LANE_W-1:0] m_tower_data,
    output wire [  NUM_SLICES/4*`EB_LANE_W-1:0] m_jet_data,
    output wire [  NUM_SLICES/4*`EB_LANE_W-1:0] m_object_data,
    output wire                                 m_lane_sof,
    output wire [               `EB_AXIS_W-1:0] m_axis_tdata,
    output wire                                 m_axis_tvalid,
    input  wire                                 m_axis_tready,
    output wire                                 m_axis_tlast,
    output wire                                 busy,
    input  wire [                         15:0] s_axil_awaddr,
    input  wire                                 s_axil_awvalid,
    output wire                                 s_axil_awready,
    input  wire [                         31:0] s_axil_wdata,
    input  wire [                          3:0] s_axil_wstrb,
    input  wire                                 s_axil_wvalid,
    output wire                                 s_axil_wready,
    output wire [                          1:0] s_axil_bresp,
    output wire                                 s_axil_bvalid,
    input  wire                                 s_axil_bready,
    input  wire [                         15:0] s_axil_araddr,
    input  wire                                 s_axil_arvalid,
    output wire                                 s_axil_arready,
    output wire [                         31:0] s_axil_rdata,
    output wire [                          1:0] s_axil_rresp,
    output wire                                 s_axil_rvalid,
    input  wire                                 s_axil_rready,
    output wire                                 irq
);

  localparam TAG_W = `EB_TAG_W;
  localparam CHAIN_DEPTH = `EB_OFF_FRAME_HEADER;

  // tag chain taps
  localparam OFF_ALIGN_READ = `EB_ALIGN_READ;
  localparam OFF_ALIGN_OUT = `EB_OFF_ALIGN_OUT;
  localparam OFF_PED_OUT = `EB_OFF_PED_OUT;
  localparam OFF_SET_SELECT = `EB_OFF_SET_SELECT;
  localparam OFF_LEARN_SNAPSHOT = `EB_OFF_LEARN_SNAPSHOT;
  localparam OFF_BUNCH_BOUNDARY = `EB_OFF_BUNCH_BOUNDARY;
  localparam OFF_BUNCH_READ = `EB_OFF_BUNCH_READ;
  localparam OFF_FIR_OUT = `EB_OFF_FIR_OUT;
  localparam OFF_LEARN = `EB_OFF_LEARN;
  localparam OFF_ID_IN = `EB_OFF_ID_IN;
  localparam OFF_DECIDE_OUT = `EB_OFF_DECIDE_OUT;
  localparam OFF_RESULT_OUT = `EB_OFF_RESULT_OUT;
  localparam OFF_CLUSTER_IN = `EB_OFF_CLUSTER_IN;
  localparam OFF_FRAME_HEADER = `EB_OFF_FRAME_HEADER;

  // reset tree, one branch per slice and per chip-level unit
  localparam UNIT_TIMING = 0;
  localparam UNIT_TAGS = 1;
  localparam UNIT_SUMS = 2;
  localparam UNIT_FRAME = 3;
  localparam UNIT_READOUT = 4;
  localparam UNIT_REGS = 5;
  localparam UNIT_LEARN = 6;
  localparam UNIT_CLUSTER = 7;
  localparam UNITS = 8;

  wire [NUM_SLICES*`EB_SLICE_RESETS-1:0] slice_rst_n;
  wire [UNITS-1:0] unit_rst_n;
  wire ports_open;

  eb_reset_tree #(
      .SLICES(NUM_SLICES),
      .UNITS (UNITS)
  ) u_reset_tree (
      .clk        (clk),
      .rst_n      (rst_n),
      .slice_rst_n(slice_rst_n),
      .unit_rst_n (unit_rst_n),
      .ports_open (ports_open)
  );

  // Closed ports ignore their strobes, valids and readies, and show their own
  // ready and valid low.
  wire bcr_open = bcr_strobe && ports_open;
  wire ecr_open = ecr_strobe && ports_open;
  wire l1a_open = l1a_strobe && ports_open;
  wire tp_request_open = tp_request && ports_open;
  wire awvalid_open = s_axil_awvalid && ports_open;
  wire wvalid_open = s_axil_wvalid && ports_open;
  wire bready_open = s_axil_bready && ports_open;
  wire arvalid_open = s_axil_arvalid && ports_open;
  wire rready_open = s_axil_rready && ports_open;
  wire tready_open = m_axis_tready && ports_open;
  wire regs_awready;
  wire regs_wready;
  wire regs_bvalid;
  wire regs_arready;
  wire regs_rvalid;
  wire readout_tvalid;

  assign s_axil_awready = regs_awready && ports_open;
  assign s_axil_wready  = regs_wready && ports_open;
  assign s_axil_bvalid  = regs_bvalid && ports_open;
  assign s_axil_arready = regs_arready && ports_open;
  assign s_axil_rvalid  = regs_rvalid && ports_open;
  assign m_axis_tvalid  = readout_tvalid && ports_open;

  // timing tag
  wire [TAG_W-1:0] tag_out;
  // the units take only the taps at their own offsets
  /* verilator lint_off UNUSEDSIGNAL */
  wire [(CHAIN_DEPTH+1)*TAG_W-1:0] tag_taps;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [TAG_W-1:0] tag_0 = tag_taps[0+:TAG_W];
  wire [TAG_W-1:0] tag_20 = tag_taps[OFF_ALIGN_READ*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_22 = tag_taps[OFF_ALIGN_OUT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_23 = tag_taps[(OFF_PED_OUT-1)*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_24 = tag_taps[OFF_PED_OUT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_41 = tag_taps[OFF_LEARN_SNAPSHOT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_50 = tag_taps[OFF_BUNCH_BOUNDARY*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_52 = tag_taps[OFF_BUNCH_READ*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_53 = tag_taps[OFF_SET_SELECT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_60 = tag_taps[OFF_FIR_OUT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_62 = tag_taps[OFF_LEARN*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_76 = tag_taps[OFF_ID_IN*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_78 = tag_taps[OFF_DECIDE_OUT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_79 = tag_taps[OFF_RESULT_OUT*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_95 = tag_taps[OFF_CLUSTER_IN*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_104 = tag_taps[(OFF_FRAME_HEADER-1)*TAG_W+:TAG_W];
  wire [TAG_W-1:0] tag_105 = tag_taps[OFF_FRAME_HEADER*TAG_W+:TAG_W];
  wire [`EB_PHASE_W-1:0] phase_next;

  // configuration bus
  wire cfg_write;
  wire cfg_read;
  wire cfg_set_write;
  wire cfg_set_read;
  wire [`EB_CFG_ADDR_W-1:0] cfg_addr;
  wire [31:0] cfg_wdata;
  wire [3:0] cfg_wstrb;
  wire [31:0] cfg_rdata;

  // shadow settings from the register block
  wire [`EB_CROSSING_W-1:0] orbit_length;
  wire [`EB_LIMITS_W-1:0] set_limits;
  wire input_mode;
  wire [`EB_SEED_THR_W-1:0] seed_threshold;
  wire [`EB_VETO_W-1:0] veto;
  wire [`EB_RAW_W-1:0] sat_code;
  wire [`EB_TABLE_W-1:0] decision_table;
  wire [`EB_WINDOW_W-1:0] ro_window;
  wire [`EB_WINDOW_W-1:0] ro_pre;
  wire [`EB_RO_LATENCY_W-1:0] ro_latency;
  wire ro_zs;
  wire ro_compress;
  wire [15:0] busy_level;
  wire [4:0] busy_queue;
  wire [`EB_CROSSING_W-1:0] tp_crossing;
  wire [7:0] tp_delay;
  wire [15:0] tp_count;
  wire [15:0] tp_spacing;

  wire spy_source;
  wire spy_on_accept;
  wire spy_on_test_pulse;
  wire [7:0] spy_post;
  wire playback_enable;
  wire [4:0] playback_length;
  wire spy_trigger;
  wire spy_arm;

  // The rate meters sit inside the register block, which also exports their
  // settings, so these end here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_ET_W-1:0] rate_threshold;
  wire [15:0] rate_gate;
  /* verilator lint_on UNUSEDSIGNAL */

  // commands
  wire commit_request;
  wire tp_command;
  wire clear_flags;
  wire clear_counters;

  // bunch-pattern port
  wire bp_req_valid;
  wire bp_req_ready;
  wire bp_req_write;
  wire [6:0] bp_req_addr;
  wire [31:0] bp_req_wdata;
  wire [3:0] bp_req_wstrb;
  wire bp_rsp_valid;
  wire [31:0] bp_rsp_rdata;

  // accept port
  wire acc_valid;
  wire [`EB_EVENT_W-1:0] acc_event;
  wire [`EB_ECR_COUNT_W-1:0] acc_ecr;
  wire [`EB_CROSSING_W-1:0] acc_crossing;
  wire [`EB_INDEX_W-1:0] acc_index;
  wire acc_test_pulse;
  wire [`EB_WINDOW_W-1:0] acc_window;
  wire [`EB_WINDOW_W-1:0] acc_pre;
  wire [`EB_RO_LATENCY_W-1:0] acc_latency;
  wire acc_zs;
  wire acc_compress;

  // timing status
  wire [`EB_CROSSING_W-1:0] orbit_length_active;
  wire timing_synchronized;
  wire commit_pending;
  wire commit_holdoff;
  wire write_hold;
  wire pattern_busy;
  wire phase_error;
  wire crossing_error;
  wire [`EB_ORBIT_COUNT_W-1:0] orbit_count;
  wire [`EB_EVENT_W-1:0] event_number;
  wire [`EB_ECR_COUNT_W-1:0] ecr_count;

  // readout status
  wire overflow;
  wire accept_lost;
  wire data_lost;
  wire event_sent;

  // slice outputs, slice 0 in the low bits
  wire [NUM_SLICES*`EB_LANE_W-1:0] sample_word;
  wire [NUM_SLICES*`EB_LANE_W-1:0] result_word;
  wire [NUM_SLICES*`EB_ET_W-1:0] tower_et;
  wire all_lanes_locked;
  wire any_lane_error;
  wire any_channel_error;

  // sums
  wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element;
  wire [`EB_TOTAL_W-1:0] crossing_total;

  // trigger objects, one column per jet lane
  wire [NUM_SLICES/4*`EB_OBJECT_COLUMN_W-1:0] object_column;

  // bunch-position correction: learning registers and status
  wire learn_enable;
  wire [`EB_LEARN_K_W-1:0] learn_k;
  wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE-1:0] learn_mask;
  wire learn_collecting;
  wire learn_installing;
  wire [`EB_CHANNEL_G_W-1:0] learn_status_channel;
  wire [11:0] learn_status_orbit;
  wire [31:0] install_count;
  wire [31:0] discard_count;
  wire learn_discard;
  wire learn_settled;

  // engine to the slices
  wire learn_valid;
  wire [3:0] learn_slice;
  wire [3:0] learn_channel;
  wire install_start;
  wire [3:0] install_slice;
  wire [3:0] install_channel;
  wire install_write;
  wire [`EB_CROSSING_W-1:0] install_crossing;
  wire [`EB_CORR_W-1:0] install_value;

  // slices to the engine, ORed over the slices
  wire learn_strobe_any;
  wire [`EB_CORR_W-1:0] learn_s_any;
  wire learn_taint_any;
  wire gate_changed_any;
  wire install_changed_any;

  // table port of the register block
  wire table_req;
  wire table_write;
  wire [3:0] table_slice;
  wire [3:0] table_channel;
  wire [`EB_CROSSING_W-1:0] table_crossing;
  wire [`EB_CORR_W-1:0] table_wdata;
  wire [`EB_CORR_W-1:0] table_wmask;
  wire table_ack;
  wire [`EB_CORR_W-1:0] table_rdata;

  eb_timing u_timing (
      .clk                (clk),
      .rst_n              (unit_rst_n[UNIT_TIMING]),
      .bcr_strobe         (bcr_open),
      .ecr_strobe         (ecr_open),
      .l1a_strobe         (l1a_open),
      .tp_request         (tp_request_open),
      .tp_command         (tp_command),
      .commit_request     (commit_request),
      .orbit_length       (orbit_length),
      .set_limits         (set_limits),
      .input_mode         (input_mode),
      .tp_crossing        (tp_crossing),
      .tp_delay           (tp_delay),
      .tp_count           (tp_count),
      .tp_spacing         (tp_spacing),
      .ro_window          (ro_window),
      .ro_pre             (ro_pre),
      .ro_latency         (ro_latency),
      .ro_zs              (ro_zs),
      .ro_compress        (ro_compress),
      .bp_req_valid       (bp_req_valid),
      .bp_req_ready       (bp_req_ready),
      .bp_req_write       (bp_req_write),
      .bp_req_addr        (bp_req_addr),
      .bp_req_wdata       (bp_req_wdata),
      .bp_req_wstrb       (bp_req_wstrb),
      .bp_rsp_valid       (bp_rsp_valid),
      .bp_rsp_rdata       (bp_rsp_rdata),
      .tag_out            (tag_out),
      .phase_next         (phase_next),
      .tp_fire            (tp_fire),
      .acc_valid          (acc_valid),
      .acc_event          (acc_event),
      .acc_ecr            (acc_ecr),
      .acc_crossing       (acc_crossing),
      .acc_index          (acc_index),
      .acc_test_pulse     (acc_test_pulse),
      .acc_window         (acc_window),
      .acc_pre            (acc_pre),
      .acc_latency        (acc_latency),
      .acc_zs             (acc_zs),
      .acc_compress       (acc_compress),
      .orbit_length_active(orbit_length_active),
      .synchronized       (timing_synchronized),
      .commit_pending     (commit_pending),
      .commit_holdoff     (commit_holdoff),
      .write_hold         (write_hold),
      .pattern_busy       (pattern_busy),
      .phase_error        (phase_error),
      .crossing_error     (crossing_error),
      .orbit_count        (orbit_count),
      .event_number       (event_number),
      .ecr_count          (ecr_count)
  );

  eb_tag_chain #(
      .DEPTH(CHAIN_DEPTH)
  ) u_tag_chain (
      .clk     (clk),
      .rst_n   (unit_rst_n[UNIT_TAGS]),
      .tag_in  (tag_out),
      .tag_taps(tag_taps)
  );

  eb_slice_array #(
      .NUM_SLICES(NUM_SLICES)
  ) u_slice_array (
      .clk              (clk),
      .slice_rst_n      (slice_rst_n),
      .regs_rst_n       (unit_rst_n[UNIT_REGS]),
      .s_lane_data      (s_lane_data),
      .tag_0            (tag_0),
      .tag_20           (tag_20),
      .tag_22           (tag_22),
      .tag_23           (tag_23),
      .tag_24           (tag_24),
      .tag_50           (tag_50),
      .tag_52           (tag_52),
      .tag_53           (tag_53),
      .tag_60           (tag_60),
      .tag_76           (tag_76),
      .tag_78           (tag_78),
      .tag_79           (tag_79),
      .orbit_length     (orbit_length_active),
      .clear_flags      (clear_flags),
      .clear_counters   (clear_counters),
      .sat_code         (sat_code),
      .veto             (veto),
      .decision_table   (decision_table),
      .spy_source       (spy_source),
      .spy_on_accept    (spy_on_accept),
      .spy_on_test_pulse(spy_on_test_pulse),
      .spy_post         (spy_post),
      .playback_enable  (playback_enable),
      .playback_length  (playback_length),
      .spy_trigger      (spy_trigger),
      .spy_arm          (spy_arm),
      .acc_valid        (acc_valid),
      .tp_fire          (tp_fire),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_set_write    (cfg_set_write),
      .cfg_set_read     (cfg_set_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (cfg_rdata),
      .learn_valid      (learn_valid),
      .learn_slice      (learn_slice),
      .learn_channel    (learn_channel),
      .install_start    (install_start),
      .install_slice    (install_slice),
      .install_channel  (install_channel),
      .install_write    (install_write),
      .install_crossing (install_crossing),
      .install_value    (install_value),
      .learn_strobe     (learn_strobe_any),
      .learn_s          (learn_s_any),
      .learn_taint      (learn_taint_any),
      .gate_changed     (gate_changed_any),
      .install_changed  (install_changed_any),
      .table_req        (table_req),
      .table_write      (table_write),
      .table_slice      (table_slice),
      .table_channel    (table_channel),
      .table_crossing   (table_crossing),
      .table_wdata      (table_wdata),
      .table_wmask      (table_wmask),
      .table_ack        (table_ack),
      .table_rdata      (table_rdata),
      .sample_word      (sample_word),
      .result_word      (result_word),
      .tower_et         (tower_et),
      .all_lanes_locked (all_lanes_locked),
      .any_lane_error   (any_lane_error),
      .any_channel_error(any_channel_error)
  );

  eb_bunch_learn #(
      .NUM_SLICES(NUM_SLICES)
  ) u_bunch_learn (
      .clk                 (clk),
      .rst_n               (unit_rst_n[UNIT_LEARN]),
      .tag_41              (tag_41),
      .tag_62              (tag_62),
      .learn_enable        (learn_enable),
      .learn_k             (learn_k),
      .learn_mask          (learn_mask),
      .clear_counters      (clear_counters),
      .learn_strobe        (learn_strobe_any),
      .learn_s             (learn_s_any),
      .learn_taint         (learn_taint_any),
      .gate_changed        (gate_changed_any),
      .install_changed     (install_changed_any),
      .learn_valid         (learn_valid),
      .learn_slice         (learn_slice),
      .learn_channel       (learn_channel),
      .install_start       (install_start),
      .install_slice       (install_slice),
      .install_channel     (install_channel),
      .install_write       (install_write),
      .install_crossing    (install_crossing),
      .install_value       (install_value),
      .learn_collecting    (learn_collecting),
      .learn_installing    (learn_installing),
      .learn_status_channel(learn_status_channel),
      .learn_status_orbit  (learn_status_orbit),
      .install_count       (install_count),
      .discard_count       (discard_count),
      .learn_discard       (learn_discard),
      .learn_settled       (learn_settled)
  );

  eb_sum #(
      .NUM_SLICES(NUM_SLICES)
  ) u_sum (
      .clk           (clk),
      .rst_n         (unit_rst_n[UNIT_SUMS]),
      .tag_79        (tag_79),
      .tower_et      (tower_et),
      .jet_element   (jet_element),
      .crossing_total(crossing_total)
  );

  eb_cluster #(
      .NUM_SLICES(NUM_SLICES)
  ) u_cluster (
      .clk           (clk),
      .rst_n         (unit_rst_n[UNIT_CLUSTER]),
      .tag_95        (tag_95),
      .seed_threshold(seed_threshold),
      .jet_element   (jet_element),
      .object_column (object_column)
  );

  eb_frame #(
      .NUM_SLICES(NUM_SLICES)
  ) u_frame (
      .clk           (clk),
      .rst_n         (unit_rst_n[UNIT_FRAME]),
      .phase_next    (phase_next),
      .tag_79        (tag_79),
      .tag_104       (tag_104),
      .tag_105       (tag_105),
      .tower_et      (tower_et),
      .result_word   (result_word),
      .jet_element   (jet_element),
      .crossing_total(crossing_total),
      .object_column (object_column),
      .m_tower_data  (m_tower_data),
      .m_jet_data    (m_jet_data),
      .m_object_data (m_object_data),
      .m_lane_sof    (m_lane_sof)
  );

  eb_readout #(
      .NUM_SLICES(NUM_SLICES)
  ) u_readout (
      .clk           (clk),
      .rst_n         (unit_rst_n[UNIT_READOUT]),
      .tag_0         (tag_0),
      .tag_24        (tag_24),
      .tag_79        (tag_79),
      .sample_word   (sample_word),
      .result_word   (result_word),
      .acc_valid     (acc_valid),
      .acc_event     (acc_event),
      .acc_ecr       (acc_ecr),
      .acc_crossing  (acc_crossing),
      .acc_index     (acc_index),
      .acc_test_pulse(acc_test_pulse),
      .acc_window    (acc_window),
      .acc_pre       (acc_pre),
      .acc_latency   (acc_latency),
      .acc_zs        (acc_zs),
      .acc_compress  (acc_compress),
      .busy_level    (busy_level),
      .busy_queue    (busy_queue),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tvalid (readout_tvalid),
      .m_axis_tready (tready_open),
      .m_axis_tlast  (m_axis_tlast),
      .busy          (busy),
      .overflow      (overflow),
      .accept_lost   (accept_lost),
      .data_lost     (data_lost),
      .event_sent    (event_sent)
  );

  eb_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) u_regs (
      .clk                 (clk),
      .rst_n               (unit_rst_n[UNIT_REGS]),
      .s_axil_awaddr       (s_axil_awaddr),
      .s_axil_awvalid      (awvalid_open),
      .s_axil_awready      (regs_awready),
      .s_axil_wdata        (s_axil_wdata),
      .s_axil_wstrb        (s_axil_wstrb),
      .s_axil_wvalid       (wvalid_open),
      .s_axil_wready       (regs_wready),
      .s_axil_bresp        (s_axil_bresp),
      .s_axil_bvalid       (regs_bvalid),
      .s_axil_bready       (bready_open),
      .s_axil_araddr       (s_axil_araddr),
      .s_axil_arvalid      (arvalid_open),
      .s_axil_arready      (regs_arready),
      .s_axil_rdata        (s_axil_rdata),
      .s_axil_rresp        (s_axil_rresp),
      .s_axil_rvalid       (regs_rvalid),
      .s_axil_rready       (rready_open),
      .cfg_write           (cfg_write),
      .cfg_read            (cfg_read),
      .cfg_set_write       (cfg_set_write),
      .cfg_set_read        (cfg_set_read),
      .cfg_addr            (cfg_addr),
      .cfg_wdata           (cfg_wdata),
      .cfg_wstrb           (cfg_wstrb),
      .cfg_rdata           (cfg_rdata),
      .orbit_length        (orbit_length),
      .set_limits          (set_limits),
      .input_mode          (input_mode),
      .seed_threshold      (seed_threshold),
      .veto                (veto),
      .sat_code            (sat_code),
      .decision_table      (decision_table),
      .ro_window           (ro_window),
      .ro_pre              (ro_pre),
      .ro_latency          (ro_latency),
      .ro_zs               (ro_zs),
      .ro_compress         (ro_compress),
      .busy_level          (busy_level),
      .busy_queue          (busy_queue),
      .tp_crossing         (tp_crossing),
      .tp_delay            (tp_delay),
      .tp_count            (tp_count),
      .tp_spacing          (tp_spacing),
      .rate_threshold      (rate_threshold),
      .rate_gate           (rate_gate),
      .spy_source          (spy_source),
      .spy_on_accept       (spy_on_accept),
      .spy_on_test_pulse   (spy_on_test_pulse),
      .spy_post            (spy_post),
      .playback_enable     (playback_enable),
      .playback_length     (playback_length),
      .commit_request      (commit_request),
      .tp_command          (tp_command),
      .spy_trigger         (spy_trigger),
      .spy_arm             (spy_arm),
      .clear_flags         (clear_flags),
      .clear_counters      (clear_counters),
      .bp_req_valid        (bp_req_valid),
      .bp_req_ready        (bp_req_ready),
      .bp_req_write        (bp_req_write),
      .bp_req_addr         (bp_req_addr),
      .bp_req_wdata        (bp_req_wdata),
      .bp_req_wstrb        (bp_req_wstrb),
      .bp_rsp_valid        (bp_rsp_valid),
      .bp_rsp_rdata        (bp_rsp_rdata),
      .synchronized        (timing_synchronized),
      .busy                (busy),
      .all_lanes_locked    (all_lanes_locked),
      .commit_pending      (commit_pending),
      .commit_holdoff      (commit_holdoff),
      .write_hold          (write_hold),
      .pattern_busy        (pattern_busy),
      .phase_error         (phase_error),
      .crossing_error      (crossing_error),
      .overflow            (overflow),
      .accept_lost         (accept_lost),
      .data_lost           (data_lost),
      .event_sent          (event_sent),
      .any_lane_error      (any_lane_error),
      .any_channel_error   (any_channel_error),
      .orbit_count         (orbit_count),
      .event_number        (event_number),
      .ecr_count           (ecr_count),
      .tower_et            (tower_et),
      .tag_79              (tag_79),
      .learn_enable        (learn_enable),
      .learn_k             (learn_k),
      .learn_mask          (learn_mask),
      .table_req           (table_req),
      .table_write         (table_write),
      .table_slice         (table_slice),
      .table_channel       (table_channel),
      .table_crossing      (table_crossing),
      .table_wdata         (table_wdata),
      .table_wmask         (table_wmask),
      .table_ack           (table_ack),
      .table_rdata         (table_rdata),
      .learn_collecting    (learn_collecting),
      .learn_installing    (learn_installing),
      .learn_status_channel(learn_status_channel),
      .learn_status_orbit  (learn_status_orbit),
      .install_count       (install_count),
      .discard_count       (discard_count),
      .learn_discard       (learn_discard),
      .learn_settled       (learn_settled),
      .irq                 (irq)
  );

endmodule
