// Register file behind the AXI4-Lite port. Global registers, status, sticky
// flags and counters live here, and the global shadow values leave as wires
// for the units that keep the active copies. Channel and lane words go out on
// the configuration bus, bunch-pattern words go to eb_timing over its request
// port, and TABLE_DATA accesses go to the slices over the table port, one at
// a time. Writes that must not land while a commit passes the pipeline wait
// with ready low.
`include "eb_defs.vh"

module eb_regs #(
    parameter NUM_SLICES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire [15:0] s_axil_awaddr,
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    output wire [ 1:0] s_axil_bresp,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    input  wire [15:0] s_axil_araddr,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,

    output wire                      cfg_write,
    output wire                      cfg_read,
    output wire                      cfg_set_write,
    output wire                      cfg_set_read,
    output wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    output wire [              31:0] cfg_wdata,
    output wire [               3:0] cfg_wstrb,
    input  wire [              31:0] cfg_rdata,

    output wire [  `EB_CROSSING_W-1:0] orbit_length,
    output wire [      `EB_VETO_W-1:0] veto,
    output wire [       `EB_RAW_W-1:0] sat_code,
    output wire [     `EB_TABLE_W-1:0] decision_table,
    output wire [    `EB_WINDOW_W-1:0] ro_window,
    output wire [    `EB_WINDOW_W-1:0] ro_pre,
    output wire [`EB_RO_LATENCY_W-1:0] ro_latency,
    output wire                        ro_zs,
    output wire                        ro_compress,
    output wire [                15:0] busy_level,
    output wire [                 4:0] busy_queue,
    output wire [  `EB_CROSSING_W-1:0] tp_crossing,
    output wire [                 7:0] tp_delay,
    output wire [                15:0] tp_count,
    output wire [                15:0] tp_spacing,
    output wire [        `EB_ET_W-1:0] rate_threshold,
    output wire [                15:0] rate_gate,
    output wire                        spy_source,
    output wire                        spy_on_accept,
    output wire                        spy_on_test_pulse,
    output wire [                 7:0] spy_post,
    output wire                        playback_enable,
    output wire [                 4:0] playback_length,
    output wire [    `EB_LIMITS_W-1:0] set_limits,
    output wire                        input_mode,
    output wire [  `EB_SEED_THR_W-1:0] seed_threshold,

    output wire commit_request,
    output wire tp_command,
    output wire spy_trigger,
    output wire spy_arm,
    output wire clear_flags,
    output wire clear_counters,

    output wire        bp_req_valid,
    input  wire        bp_req_ready,
    output wire        bp_req_write,
    output wire [ 6:0] bp_req_addr,
    output wire [31:0] bp_req_wdata,
    output wire [ 3:0] bp_req_wstrb,
    input  wire        bp_rsp_valid,
    input  wire [31:0] bp_rsp_rdata,

    output wire                                         learn_enable,
    output wire [                    `EB_LEARN_K_W-1:0] learn_k,
    output wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE-1:0] learn_mask,
    input  wire                                         learn_collecting,
    input  wire                                         learn_installing,
    input  wire                                         learn_settled,
    input  wire [                  `EB_CHANNEL_G_W-1:0] learn_status_channel,
    input  wire [                   `EB_CROSSING_W-1:0] learn_status_orbit,
    input  wire [                                 31:0] install_count,
    input  wire [                                 31:0] discard_count,
    input  wire                                         learn_discard,

    output wire                        table_req,
    output wire                        table_write,
    output wire [                 3:0] table_slice,
    output wire [                 3:0] table_channel,
    output wire [`EB_BUNCH_ADDR_W-1:0] table_crossing,
    output wire [      `EB_CORR_W-1:0] table_wdata,
    output wire [      `EB_CORR_W-1:0] table_wmask,
    input  wire                        table_ack,
    input  wire [      `EB_CORR_W-1:0] table_rdata,

    // The name is shared with eb_timing and only clashes with a C++ keyword
    // inside the simulator's generated code, which renames it.
    /* verilator lint_off SYMRSVDWORD */
    input wire                         synchronized,
    /* verilator lint_on SYMRSVDWORD */
    input wire                         busy,
    input wire                         all_lanes_locked,
    input wire                         commit_pending,
    input wire                         commit_holdoff,
    input wire                         write_hold,
    input wire                         pattern_busy,
    input wire                         phase_error,
    input wire                         crossing_error,
    input wire                         overflow,
    input wire                         accept_lost,
    input wire                         data_lost,
    input wire                         event_sent,
    input wire                         any_lane_error,
    input wire                         any_channel_error,
    input wire [`EB_ORBIT_COUNT_W-1:0] orbit_count,
    input wire [      `EB_EVENT_W-1:0] event_number,
    input wire [  `EB_ECR_COUNT_W-1:0] ecr_count,

    input wire [NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input wire [          `EB_TAG_W-1:0] tag_79,

    output wire irq
);

  localparam [7:0] SLICE_COUNT = NUM_SLICES[7:0];

  // release 1.5
  localparam [3:0] VERSION_MAJOR = 4'd1;
  localparam [3:0] VERSION_MINOR = 4'd5;

  localparam [31:0] ID_VALUE = {16'hEB50, SLICE_COUNT, VERSION_MAJOR, VERSION_MINOR};

  // address regions
  localparam [2:0] REGION_GLOBAL = 3'd0;
  localparam [2:0] REGION_CHANNEL = 3'd2;
  localparam [2:0] REGION_PATTERN = 3'd3;
  localparam [2:0] REGION_TABLE = 3'd4;
  localparam [2:0] REGION_SET = 3'd5;

  // bunch-pattern port states
  localparam [1:0] PATTERN_IDLE = 2'd0;
  localparam [1:0] PATTERN_REQUEST = 2'd1;
  localparam [1:0] PATTERN_RESPONSE = 2'd2;

  // front end
  wire        wr_req_valid;
  wire [15:0] wr_req_addr;
  wire [31:0] wr_req_data;
  wire [ 3:0] wr_req_strb;
  wire        wr_req_ready;
  wire        wr_accept;
  reg         wr_done_reg;
  reg         wr_error_reg;
  wire        rd_hold;
  wire        rd_req_valid;
  wire [15:0] rd_req_addr;
  wire        rd_done;
  wire        rd_error;
  wire [31:0] rd_data;
  wire        rd_readable;
  wire        read_idle;
  wire        rd_pattern;
  wire        read_cfg_issue;
  wire        read_cfg_set;
  wire        read_table_decode;
  wire        read_table_wait;
  wire        rd_table_pending;

  eb_axil_slave #(
      .ADDR_W(16),
      .DATA_W(32)
  ) u_axil_slave (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .wr_req_valid  (wr_req_valid),
      .wr_req_addr   (wr_req_addr),
      .wr_req_data   (wr_req_data),
      .wr_req_strb   (wr_req_strb),
      .wr_req_ready  (wr_req_ready),
      .wr_accept     (wr_accept),
      .wr_done       (wr_done_reg),
      .wr_error      (wr_error_reg),
      .rd_hold       (rd_hold),
      .rd_req_valid  (rd_req_valid),
      .rd_req_addr   (rd_req_addr),
      .rd_done       (rd_done),
      .rd_error      (rd_error),
      .rd_data       (rd_data)
  );

  // write decode, registered while the request waits
  reg        wr_decoded_reg;
  reg  [2:0] wr_region_reg;
  reg        wr_writable_reg;
  reg        wr_held_reg;

  // a write never looks at the readable bit
  /* verilator lint_off UNUSEDSIGNAL */
  wire [5:0] wr_access;
  /* verilator lint_on UNUSEDSIGNAL */

  eb_regs_map #(
      .NUM_SLICES(NUM_SLICES)
  ) u_write_map (
      .address(wr_req_addr),
      .access (wr_access)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_decoded_reg <= 1'b0;
    end else begin
      wr_decoded_reg <= wr_req_valid && !wr_accept;
    end
  end

  always @(posedge clk) begin
    wr_region_reg   <= wr_access[2:0];
    wr_writable_reg <= wr_access[4];
    wr_held_reg     <= wr_access[5];
  end

  // bunch-pattern port
  reg  [ 1:0] pattern_state_reg;
  reg         pattern_owner_read_reg;
  reg         pattern_prefer_read_reg;
  reg         bp_req_write_reg;
  reg  [ 6:0] bp_req_addr_reg;
  reg  [31:0] bp_req_wdata_reg;
  reg  [ 3:0] bp_req_wstrb_reg;

  wire        wr_pattern = wr_decoded_reg && (wr_region_reg == REGION_PATTERN);
  wire        pattern_grant_read = rd_pattern && (!wr_pattern || pattern_prefer_read_reg);
  wire        pattern_grant_write = wr_pattern && !pattern_grant_read;
  wire        pattern_rsp = (pattern_state_reg == PATTERN_RESPONSE) && bp_rsp_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      pattern_state_reg       <= PATTERN_IDLE;
      pattern_owner_read_reg  <= 1'b0;
      pattern_prefer_read_reg <= 1'b0;
    end else begin
      case (pattern_state_reg)
        PATTERN_IDLE: begin
          if (pattern_grant_read || pattern_grant_write) begin
            pattern_state_reg       <= PATTERN_REQUEST;
            pattern_owner_read_reg  <= pattern_grant_read;
            pattern_prefer_read_reg <= !pattern_grant_read;
          end
        end
        PATTERN_REQUEST: begin
          if (bp_req_ready) begin
            pattern_state_reg <= PATTERN_RESPONSE;
          end
        end
        default: begin
          if (bp_rsp_valid) begin
            pattern_state_reg <= PATTERN_IDLE;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (pattern_state_reg == PATTERN_IDLE) begin
      bp_req_write_reg <= !pattern_grant_read;
      bp_req_addr_reg  <= pattern_grant_read ? rd_req_addr[8:2] : wr_req_addr[8:2];
      bp_req_wdata_reg <= wr_req_data;
      bp_req_wstrb_reg <= pattern_grant_read ? 4'd0 : wr_req_strb;
    end
  end

  assign bp_req_valid = (pattern_state_reg == PATTERN_REQUEST);
  assign bp_req_write = bp_req_write_reg;
  assign bp_req_addr  = bp_req_addr_reg;
  assign bp_req_wdata = bp_req_wdata_reg;
  assign bp_req_wstrb = bp_req_wstrb_reg;

  // A pattern write completes its AXI handshake in the cycle eb_timing takes
  // the request, so the hold-off and the copy-back both hold it through
  // bp_req_ready. Other held writes wait on write_hold directly.
  wire pattern_write_go = (pattern_state_reg == PATTERN_REQUEST) && !pattern_owner_read_reg &&
      bp_req_ready;

  // A TABLE_DATA write is taken only while no TABLE_DATA read is between its
  // AR handshake and its answer, so the slices see one access at a time. A
  // TABLE_ADDR write waits out the cycle after the AR handshake of a
  // TABLE_DATA read (eb_regs_table).
  wire wr_addr_hold;

  assign wr_req_ready = wr_decoded_reg &&
      ((wr_region_reg == REGION_PATTERN) ? pattern_write_go :
       (wr_region_reg == REGION_TABLE) ? !rd_table_pending :
       !(wr_held_reg && write_hold) && !((wr_region_reg == REGION_GLOBAL) && wr_addr_hold));

  // write actions
  wire wr_ok = wr_accept && wr_writable_reg;
  wire wr_global = wr_ok && (wr_region_reg == REGION_GLOBAL);
  wire wr_channel = wr_ok && (wr_region_reg == REGION_CHANNEL);
  wire wr_set = wr_ok && (wr_region_reg == REGION_SET);
  wire [5:0] wr_word = wr_req_addr[7:2];
  wire wr_table = wr_decoded_reg && (wr_region_reg == REGION_TABLE);

  // global shadow registers
  wire [31:0] rd_shadow_value;

  eb_regs_shadow #(
      .NUM_SLICES(NUM_SLICES)
  ) u_shadow (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_global        (wr_global),
      .wr_word          (wr_word),
      .wr_req_data      (wr_req_data),
      .wr_req_strb      (wr_req_strb),
      .rd_word          (rd_req_addr[7:2]),
      .rd_value         (rd_shadow_value),
      .orbit_length     (orbit_length),
      .veto             (veto),
      .sat_code         (sat_code),
      .decision_table   (decision_table),
      .ro_window        (ro_window),
      .ro_pre           (ro_pre),
      .ro_latency       (ro_latency),
      .ro_zs            (ro_zs),
      .ro_compress      (ro_compress),
      .busy_level       (busy_level),
      .busy_queue       (busy_queue),
      .tp_crossing      (tp_crossing),
      .tp_delay         (tp_delay),
      .tp_count         (tp_count),
      .tp_spacing       (tp_spacing),
      .rate_threshold   (rate_threshold),
      .rate_gate        (rate_gate),
      .spy_source       (spy_source),
      .spy_on_accept    (spy_on_accept),
      .spy_on_test_pulse(spy_on_test_pulse),
      .spy_post         (spy_post),
      .playback_enable  (playback_enable),
      .playback_length  (playback_length),
      .set_limits       (set_limits),
      .input_mode       (input_mode),
      .seed_threshold   (seed_threshold)
  );

  // commands, sticky flags, interrupt and counters
  wire [31:0] rd_status_value;

  eb_regs_status u_status (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_global        (wr_global),
      .wr_word          (wr_word),
      .wr_req_data      (wr_req_data),
      .wr_req_strb      (wr_req_strb),
      .rd_word          (rd_req_addr[7:2]),
      .rd_value         (rd_status_value),
      .phase_error      (phase_error),
      .crossing_error   (crossing_error),
      .overflow         (overflow),
      .accept_lost      (accept_lost),
      .data_lost        (data_lost),
      .event_sent       (event_sent),
      .any_lane_error   (any_lane_error),
      .any_channel_error(any_channel_error),
      .learn_discard    (learn_discard),
      .commit_request   (commit_request),
      .tp_command       (tp_command),
      .spy_trigger      (spy_trigger),
      .spy_arm          (spy_arm),
      .clear_flags      (clear_flags),
      .clear_counters   (clear_counters),
      .irq              (irq)
  );

  // table port and learning set-up
  wire [31:0] rd_table_value;
  wire        table_g_exists;
  wire        table_write_start;
  wire        table_write_done;

  eb_regs_table #(
      .NUM_SLICES(NUM_SLICES)
  ) u_table (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_global        (wr_global),
      .wr_word          (wr_word),
      .wr_mask_index    (wr_req_addr[4:2]),
      .wr_req_data      (wr_req_data),
      .wr_req_strb      (wr_req_strb),
      .wr_accept        (wr_accept),
      .wr_table         (wr_table),
      .rd_req_valid     (rd_req_valid),
      .rd_req_addr      (rd_req_addr[15:2]),
      .rd_readable      (rd_readable),
      .read_idle        (read_idle),
      .read_table_decode(read_table_decode),
      .read_table_wait  (read_table_wait),
      .rd_value         (rd_table_value),
      .rd_hold          (rd_hold),
      .rd_table_pending (rd_table_pending),
      .wr_addr_hold     (wr_addr_hold),
      .table_g_exists   (table_g_exists),
      .table_write_start(table_write_start),
      .table_write_done (table_write_done),
      .table_req        (table_req),
      .table_write      (table_write),
      .table_slice      (table_slice),
      .table_channel    (table_channel),
      .table_crossing   (table_crossing),
      .table_wdata      (table_wdata),
      .table_wmask      (table_wmask),
      .table_ack        (table_ack),
      .learn_enable     (learn_enable),
      .learn_k          (learn_k),
      .learn_mask       (learn_mask)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_reg  <= 1'b0;
      wr_error_reg <= 1'b0;
    end else begin
      wr_done_reg <= (wr_accept && (wr_region_reg != REGION_PATTERN) && !table_write_start) ||
          (pattern_rsp && !pattern_owner_read_reg) || table_write_done;
      if (wr_accept) begin
        wr_error_reg <= !wr_writable_reg || (wr_table && !table_g_exists);
      end
    end
  end

  // rate meters
  wire [15:0] rate_count;

  eb_rate_meter #(
      .NUM_SLICES(NUM_SLICES)
  ) u_rate_meter (
      .clk       (clk),
      .rst_n     (rst_n),
      .tag_79    (tag_79),
      .tower_et  (tower_et),
      .threshold (rate_threshold),
      .gate      (rate_gate),
      .rd_channel(rd_req_addr[11:2]),
      .rd_count  (rate_count)
  );

  // Configuration bus, writes first. A set-block address holds slice,
  // channel, set and word in the bits that hold slice, channel and word of a
  // channel block, so both go out on cfg_addr alike.
  reg         cfg_write_reg;
  reg         cfg_read_reg;
  reg         cfg_set_write_reg;
  reg         cfg_set_read_reg;
  reg  [11:0] cfg_addr_reg;
  reg  [31:0] cfg_wdata_reg;
  reg  [ 3:0] cfg_wstrb_reg;

  wire        cfg_read_now = read_cfg_issue && !wr_channel && !wr_set;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_write_reg     <= 1'b0;
      cfg_read_reg      <= 1'b0;
      cfg_set_write_reg <= 1'b0;
      cfg_set_read_reg  <= 1'b0;
    end else begin
      cfg_write_reg     <= wr_channel;
      cfg_read_reg      <= cfg_read_now && !read_cfg_set;
      cfg_set_write_reg <= wr_set;
      cfg_set_read_reg  <= cfg_read_now && read_cfg_set;
    end
  end

  always @(posedge clk) begin
    if (wr_channel || wr_set) begin
      cfg_addr_reg  <= {wr_req_addr[13:10], wr_req_addr[9:6], wr_req_addr[5:2]};
      cfg_wdata_reg <= wr_req_data;
      cfg_wstrb_reg <= wr_req_strb;
    end else if (cfg_read_now) begin
      cfg_addr_reg <= {rd_req_addr[13:10], rd_req_addr[9:6], rd_req_addr[5:2]};
    end
  end

  assign cfg_write     = cfg_write_reg;
  assign cfg_read      = cfg_read_reg;
  assign cfg_set_write = cfg_set_write_reg;
  assign cfg_set_read  = cfg_set_read_reg;
  assign cfg_addr      = cfg_addr_reg;
  assign cfg_wdata     = cfg_wdata_reg;
  assign cfg_wstrb     = cfg_wstrb_reg;

  // read side
  eb_regs_read #(
      .NUM_SLICES(NUM_SLICES),
      .ID_VALUE  (ID_VALUE)
  ) u_read (
      .clk                 (clk),
      .rst_n               (rst_n),
      .rd_req_valid        (rd_req_valid),
      .rd_req_addr         (rd_req_addr),
      .rd_done             (rd_done),
      .rd_error            (rd_error),
      .rd_data             (rd_data),
      .rd_readable         (rd_readable),
      .read_idle           (read_idle),
      .read_pattern        (rd_pattern),
      .read_cfg_issue      (read_cfg_issue),
      .read_cfg_set        (read_cfg_set),
      .read_table_decode   (read_table_decode),
      .read_table_wait     (read_table_wait),
      .rd_shadow_value     (rd_shadow_value),
      .rd_status_value     (rd_status_value),
      .rd_table_value      (rd_table_value),
      .rate_count          (rate_count),
      .cfg_read_now        (cfg_read_now),
      .cfg_rdata           (cfg_rdata),
      .pattern_read_done   (pattern_rsp && pattern_owner_read_reg),
      .bp_rsp_rdata        (bp_rsp_rdata),
      .table_g_exists      (table_g_exists),
      .table_ack           (table_ack),
      .table_rdata         (table_rdata),
      .synchronized        (synchronized),
      .busy                (busy),
      .all_lanes_locked    (all_lanes_locked),
      .commit_pending      (commit_pending),
      .commit_holdoff      (commit_holdoff),
      .pattern_busy        (pattern_busy),
      .orbit_count         (orbit_count),
      .event_number        (event_number),
      .ecr_count           (ecr_count),
      .learn_collecting    (learn_collecting),
      .learn_installing    (learn_installing),
      .learn_settled       (learn_settled),
      .learn_status_channel(learn_status_channel),
      .learn_status_orbit  (learn_status_orbit),
      .install_count       (install_count),
      .discard_count       (discard_count)
  );

endmodule
