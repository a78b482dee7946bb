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

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE * NUM_SLICES;
  localparam [`EB_CHANNEL_G_W:0] CHANNEL_LIMIT = CHANNELS[`EB_CHANNEL_G_W:0];
  localparam LEARN_MASK_BITS = 256;
  localparam integer BUSY_LEVEL_BEATS = 384 * NUM_SLICES;
  localparam [7:0] SLICE_COUNT = NUM_SLICES[7:0];

  // release 1.0
  localparam [3:0] VERSION_MAJOR = 4'd1;
  localparam [3:0] VERSION_MINOR = 4'd1;

  localparam [15:0] BUSY_LEVEL_DEFAULT = BUSY_LEVEL_BEATS[15:0];
  localparam [4:0] BUSY_QUEUE_DEFAULT = 5'd12;
  localparam [7:0] SPY_POST_DEFAULT = 8'd16;
  localparam [`EB_ET_W-1:0] RATE_THRESHOLD_DEFAULT = 1;
  localparam [15:0] RATE_GATE_DEFAULT = 16'd1;
  localparam [31:0] ID_VALUE = {16'hEB50, SLICE_COUNT, VERSION_MAJOR, VERSION_MINOR};
  localparam CFG_READ_CYCLES = `EB_CFG_READ_LATENCY + 1;

  // global register words (address bits 7:2)
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_COMMIT = 6'd1;
  localparam [5:0] WORD_STATUS = 6'd2;
  localparam [5:0] WORD_STICKY = 6'd3;
  localparam [5:0] WORD_IRQ_ENABLE = 6'd4;
  localparam [5:0] WORD_COMMAND = 6'd5;
  localparam [5:0] WORD_ORBIT_COUNT = 6'd6;
  localparam [5:0] WORD_EVENT_NUMBER = 6'd7;
  localparam [5:0] WORD_OVERFLOW_COUNT = 6'd8;
  localparam [5:0] WORD_DATA_LOST_COUNT = 6'd9;
  localparam [5:0] WORD_EVENT_COUNT = 6'd10;
  localparam [5:0] WORD_LOST_COUNT = 6'd11;
  localparam [5:0] WORD_ORBIT_LENGTH = 6'd16;
  localparam [5:0] WORD_VETO = 6'd17;
  localparam [5:0] WORD_SAT_CODE = 6'd18;
  localparam [5:0] WORD_DECISION_TABLE = 6'd19;
  localparam [5:0] WORD_READOUT_CONFIG = 6'd20;
  localparam [5:0] WORD_BUSY_CONFIG = 6'd21;
  localparam [5:0] WORD_TP_CONFIG = 6'd22;
  localparam [5:0] WORD_TP_REPEAT = 6'd23;
  localparam [5:0] WORD_RATE_CONFIG = 6'd24;
  localparam [5:0] WORD_SPY_CONFIG = 6'd25;
  localparam [5:0] WORD_PLAYBACK_CONFIG = 6'd26;
  localparam [5:0] WORD_LEARN_CONFIG = 6'd28;
  localparam [5:0] WORD_LEARN_STATUS = 6'd29;
  localparam [5:0] WORD_INSTALL_COUNT = 6'd30;
  localparam [5:0] WORD_DISCARD_COUNT = 6'd31;
  localparam [5:0] WORD_TABLE_ADDR = 6'd32;
  localparam [5:0] WORD_TABLE_DATA = 6'd33;

  // LEARN_MASK words 40 to 47 share address bits 7:5
  localparam [2:0] LEARN_MASK_PAGE = 3'b101;

  // lane block words beyond the shared ones
  localparam [3:0] WORD_SPY_ADDR = 4'd4;
  localparam [3:0] WORD_SPY_DATA = 4'd5;
  localparam [3:0] WORD_PLAYBACK_ADDR = 4'd6;
  localparam [3:0] WORD_PLAYBACK_DATA = 4'd7;

  // address regions
  localparam [2:0] REGION_GLOBAL = 3'd0;
  localparam [2:0] REGION_RATE = 3'd1;
  localparam [2:0] REGION_CHANNEL = 3'd2;
  localparam [2:0] REGION_PATTERN = 3'd3;
  localparam [2:0] REGION_TABLE = 3'd4;

  // sticky flags set by pulses, bits 4:0 of STICKY
  localparam STICKY_PULSES = 5;
  localparam IRQ_SOURCES = 8;

  // read back-end states
  localparam [2:0] READ_IDLE = 3'd0;
  localparam [2:0] READ_DECODE = 3'd1;
  localparam [2:0] READ_RATE = 3'd2;
  localparam [2:0] READ_CFG_ISSUE = 3'd3;
  localparam [2:0] READ_CFG_WAIT = 3'd4;
  localparam [2:0] READ_PATTERN = 3'd5;
  localparam [2:0] READ_TABLE = 3'd6;

  // bunch-pattern port states
  localparam [1:0] PATTERN_IDLE = 2'd0;
  localparam [1:0] PATTERN_REQUEST = 2'd1;
  localparam [1:0] PATTERN_RESPONSE = 2'd2;

  // Access of one address: {held, writable, readable, region}. Held writes
  // wait for the end of the commit hold-off. Address bits 1:0 are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] access_decode;
    input [15:0] addr;
    reg readable;
    reg writable;
    reg held;
    reg [2:0] region;
    begin
      readable = 1'b0;
      writable = 1'b0;
      held     = 1'b0;
      region   = REGION_GLOBAL;
      if ((addr[15:8] == 8'd0) && (addr[7:5] == LEARN_MASK_PAGE)) begin
        readable = 1'b1;
        writable = 1'b1;
      end else if (addr[15:8] == 8'd0) begin
        case (addr[7:2])
          WORD_ID, WORD_STATUS, WORD_ORBIT_COUNT, WORD_EVENT_NUMBER,
          WORD_OVERFLOW_COUNT, WORD_DATA_LOST_COUNT, WORD_EVENT_COUNT, WORD_LOST_COUNT,
          WORD_LEARN_STATUS, WORD_INSTALL_COUNT, WORD_DISCARD_COUNT: begin
            readable = 1'b1;
          end
          WORD_STICKY, WORD_IRQ_ENABLE, WORD_LEARN_CONFIG, WORD_TABLE_ADDR: begin
            readable = 1'b1;
            writable = 1'b1;
          end
          WORD_TABLE_DATA: begin
            region   = REGION_TABLE;
            readable = 1'b1;
            writable = 1'b1;
          end
          WORD_COMMAND: begin
            writable = 1'b1;
          end
          WORD_COMMIT, WORD_ORBIT_LENGTH, WORD_VETO, WORD_SAT_CODE, WORD_DECISION_TABLE,
          WORD_READOUT_CONFIG, WORD_BUSY_CONFIG, WORD_TP_CONFIG, WORD_TP_REPEAT,
          WORD_RATE_CONFIG, WORD_SPY_CONFIG, WORD_PLAYBACK_CONFIG: begin
            readable = 1'b1;
            writable = 1'b1;
            held     = 1'b1;
          end
          default: begin
          end
        endcase
      end else if (addr[15:9] == 7'h08) begin
        region   = REGION_PATTERN;
        readable = 1'b1;
        writable = 1'b1;
        held     = 1'b1;
      end else if (addr[15:12] == 4'h3) begin
        region   = REGION_RATE;
        readable = ({22'd0, addr[11:2]} < CHANNELS);
      end else if ((addr[15:14] == 2'b01) && ({28'd0, addr[13:10]} < NUM_SLICES)) begin
        region = REGION_CHANNEL;
        if (addr[9:6] != `EB_CFG_LANE_SLOT) begin
          case (addr[5:2])
            `EB_WORD_PED_VALUE, `EB_WORD_PED_AVERAGE: begin
              readable = 1'b1;
            end
            `EB_WORD_CH_STATUS: begin
              readable = 1'b1;
              writable = 1'b1;
            end
            default: begin
              readable = 1'b1;
              writable = 1'b1;
              held     = 1'b1;
            end
          endcase
        end else begin
          case (addr[5:2])
            `EB_WORD_LANE_STATUS, `EB_WORD_LANE_ERRORS, WORD_SPY_DATA: begin
              readable = 1'b1;
            end
            `EB_WORD_LANE_STICKY, WORD_SPY_ADDR, WORD_PLAYBACK_ADDR: begin
              readable = 1'b1;
              writable = 1'b1;
            end
            WORD_PLAYBACK_DATA: begin
              writable = 1'b1;
            end
            default: begin
            end
          endcase
        end
      end
      access_decode = {held, writable, readable, region};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] merge_bytes;
    input [31:0] old_value;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      merge_bytes = old_value;
      for (b = 0; b < 4; b = b + 1) begin
        if (strb[b]) merge_bytes[b*8+:8] = data[b*8+:8];
      end
    end
  endfunction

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
  reg         rd_done;
  reg         rd_error;
  reg  [31:0] rd_data;
  reg  [ 2:0] read_state_reg;
  reg  [ 2:0] rd_region_reg;
  reg         rd_readable_reg;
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
  wire [5:0] wr_access = access_decode(wr_req_addr);
  /* verilator lint_on UNUSEDSIGNAL */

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
  wire        rd_pattern = (read_state_reg == READ_PATTERN);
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
  // bp_req_ready. Other held writes wait on commit_holdoff directly.
  wire pattern_write_go = (pattern_state_reg == PATTERN_REQUEST) && !pattern_owner_read_reg &&
      bp_req_ready;

  // A TABLE_DATA write is taken only while no TABLE_DATA read is between its
  // AR handshake and its answer, so the slices see one access at a time.
  assign wr_req_ready = wr_decoded_reg &&
      ((wr_region_reg == REGION_PATTERN) ? pattern_write_go :
       (wr_region_reg == REGION_TABLE) ? !rd_table_pending : !(wr_held_reg && commit_holdoff));

  // write actions
  wire wr_ok = wr_accept && wr_writable_reg;
  wire wr_global = wr_ok && (wr_region_reg == REGION_GLOBAL);
  wire wr_channel = wr_ok && (wr_region_reg == REGION_CHANNEL);
  wire [5:0] wr_word = wr_req_addr[7:2];
  wire [4:0] wr_low_bits = wr_req_strb[0] ? wr_req_data[4:0] : 5'd0;

  wire commit_write = wr_global && (wr_word == WORD_COMMIT);
  wire sticky_write = wr_global && (wr_word == WORD_STICKY);
  wire command_write = wr_global && (wr_word == WORD_COMMAND);
  wire counters_clear = command_write && wr_low_bits[4];
  wire discard_clear = sticky_write && wr_req_strb[0] && wr_req_data[`EB_STICKY_LEARN_DISCARD];

  // table address, stepped by every completed TABLE_DATA access
  reg [`EB_BUNCH_ADDR_W-1:0] table_x_reg;
  reg [`EB_CHANNEL_G_W-1:0] table_g_reg;
  reg table_increment_reg;
  wire table_done;

  wire [31:0] table_addr_word = {table_increment_reg, 7'd0, table_g_reg, 4'd0, table_x_reg};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] table_addr_merged = merge_bytes(table_addr_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      table_x_reg         <= {`EB_BUNCH_ADDR_W{1'b0}};
      table_g_reg         <= {`EB_CHANNEL_G_W{1'b0}};
      table_increment_reg <= 1'b0;
    end else if (wr_global && (wr_word == WORD_TABLE_ADDR)) begin
      table_x_reg         <= table_addr_merged[11:0];
      table_g_reg         <= table_addr_merged[23:16];
      table_increment_reg <= table_addr_merged[31];
    end else if (table_done && table_increment_reg) begin
      table_x_reg <= table_x_reg + 1'b1;
    end
  end

  // Channel g = 16q + r lies in slice q, or in slice q + 1 exactly when
  // q + r >= 15 (true for every g below 240). The channel within the slice is
  // then g + slice modulo 16.
  wire [3:0] table_g_high = table_g_reg[7:4];
  wire [3:0] table_g_low = table_g_reg[3:0];
  wire [4:0] table_digit_sum = {1'b0, table_g_high} + {1'b0, table_g_low};
  wire [3:0] table_g_slice = table_g_high + {3'd0, (table_digit_sum >= 5'd15)};
  wire [3:0] table_g_channel = table_g_low + table_g_slice;
  wire table_g_exists = ({1'b0, table_g_reg} < CHANNEL_LIMIT);

  // table port
  reg table_busy_reg;
  reg table_req_reg;
  reg table_write_reg;
  reg [3:0] table_slice_reg;
  reg [3:0] table_channel_reg;
  reg [`EB_BUNCH_ADDR_W-1:0] table_crossing_reg;
  reg [`EB_CORR_W-1:0] table_wdata_reg;
  reg [`EB_CORR_W-1:0] table_wmask_reg;

  wire table_write_access = wr_accept && (wr_region_reg == REGION_TABLE);
  wire table_read_access = (read_state_reg == READ_DECODE) && rd_readable_reg &&
      (rd_region_reg == REGION_TABLE);
  wire table_write_start = table_write_access && table_g_exists;
  wire table_read_start = table_read_access && table_g_exists;
  wire [`EB_CORR_W-1:0] table_strobe_mask = {
    {(`EB_CORR_W - 8) {wr_req_strb[1]}}, {8{wr_req_strb[0]}}
  };

  assign table_done = table_busy_reg && table_ack;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_busy_reg     <= 1'b0;
      table_req_reg      <= 1'b0;
      table_write_reg    <= 1'b0;
      table_slice_reg    <= 4'd0;
      table_channel_reg  <= 4'd0;
      table_crossing_reg <= {`EB_BUNCH_ADDR_W{1'b0}};
      table_wdata_reg    <= {`EB_CORR_W{1'b0}};
      table_wmask_reg    <= {`EB_CORR_W{1'b0}};
    end else begin
      table_req_reg <= table_write_start || table_read_start;
      if (table_write_start || table_read_start) begin
        table_busy_reg     <= 1'b1;
        table_write_reg    <= table_write_start;
        table_slice_reg    <= table_g_slice;
        table_channel_reg  <= table_g_channel;
        table_crossing_reg <= table_x_reg;
        table_wdata_reg    <= wr_req_data[`EB_CORR_W-1:0];
        table_wmask_reg    <= table_write_start ? table_strobe_mask : {`EB_CORR_W{1'b0}};
      end else if (table_done) begin
        table_busy_reg <= 1'b0;
      end
    end
  end

  assign table_req      = table_req_reg;
  assign table_write    = table_write_reg;
  assign table_slice    = table_slice_reg;
  assign table_channel  = table_channel_reg;
  assign table_crossing = table_crossing_reg;
  assign table_wdata    = table_wdata_reg;
  assign table_wmask    = table_wmask_reg;

  // A TABLE_DATA read that arrived behind a TABLE_DATA write would wait for
  // the write's answer as well as its own and could miss its response limit,
  // so no read address is taken while such a write waits or runs.
  wire rd_table_addr = (rd_req_addr[15:2] == {8'd0, WORD_TABLE_DATA});

  assign rd_hold = (wr_decoded_reg && (wr_region_reg == REGION_TABLE)) ||
      (table_busy_reg && table_write_reg);
  assign rd_table_pending = ((read_state_reg == READ_IDLE) && rd_req_valid && rd_table_addr) ||
      ((read_state_reg == READ_DECODE) && (rd_region_reg == REGION_TABLE)) ||
      (read_state_reg == READ_TABLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      wr_done_reg  <= 1'b0;
      wr_error_reg <= 1'b0;
    end else begin
      wr_done_reg <= (wr_accept && (wr_region_reg != REGION_PATTERN) && !table_write_start) ||
          (pattern_rsp && !pattern_owner_read_reg) || (table_done && table_write_reg);
      if (wr_accept) begin
        wr_error_reg <= !wr_writable_reg || (table_write_access && !table_g_exists);
      end
    end
  end

  // global shadow registers
  reg [`EB_CROSSING_W-1:0] orbit_length_reg;
  reg [`EB_VETO_W-1:0] veto_reg;
  reg [`EB_RAW_W-1:0] sat_code_reg;
  reg [`EB_TABLE_W-1:0] decision_table_reg;
  reg [`EB_WINDOW_W-1:0] ro_window_reg;
  reg [`EB_WINDOW_W-1:0] ro_pre_reg;
  reg [`EB_RO_LATENCY_W-1:0] ro_latency_reg;
  reg ro_zs_reg;
  reg [15:0] busy_level_reg;
  reg [4:0] busy_queue_reg;
  reg [`EB_CROSSING_W-1:0] tp_crossing_reg;
  reg [7:0] tp_delay_reg;
  reg [15:0] tp_count_reg;
  reg [15:0] tp_spacing_reg;
  reg [`EB_ET_W-1:0] rate_threshold_reg;
  reg [15:0] rate_gate_reg;
  reg spy_source_reg;
  reg spy_on_accept_reg;
  reg spy_on_test_pulse_reg;
  reg [7:0] spy_post_reg;
  reg playback_enable_reg;
  reg [4:0] playback_length_reg;

  // register images as read
  wire [31:0] orbit_length_word = {20'd0, orbit_length_reg};
  wire [31:0] veto_word = {28'd0, veto_reg};
  wire [31:0] sat_code_word = {18'd0, sat_code_reg};
  wire [31:0] readout_config_word = {
    15'd0, ro_zs_reg, 1'b0, ro_latency_reg, 1'b0, ro_pre_reg, 1'b0, ro_window_reg
  };
  wire [31:0] busy_config_word = {11'd0, busy_queue_reg, busy_level_reg};
  wire [31:0] tp_config_word = {8'd0, tp_delay_reg, 4'd0, tp_crossing_reg};
  wire [31:0] tp_repeat_word = {tp_spacing_reg, tp_count_reg};
  wire [31:0] rate_config_word = {rate_gate_reg, 6'd0, rate_threshold_reg};
  wire [31:0] spy_config_word = {
    16'd0, spy_post_reg, 5'd0, spy_on_test_pulse_reg, spy_on_accept_reg, spy_source_reg
  };
  wire [31:0] playback_config_word = {19'd0, playback_length_reg, 7'd0, playback_enable_reg};

  // Bits that are not fields are never stored, so each merge is cut back to
  // the fields of its register.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] orbit_length_merged = merge_bytes(orbit_length_word, wr_req_data, wr_req_strb);
  wire [31:0] veto_merged = merge_bytes(veto_word, wr_req_data, wr_req_strb);
  wire [31:0] sat_code_merged = merge_bytes(sat_code_word, wr_req_data, wr_req_strb);
  wire [31:0] readout_config_merged = merge_bytes(readout_config_word, wr_req_data, wr_req_strb);
  wire [31:0] busy_config_merged = merge_bytes(busy_config_word, wr_req_data, wr_req_strb);
  wire [31:0] tp_config_merged = merge_bytes(tp_config_word, wr_req_data, wr_req_strb);
  wire [31:0] rate_config_merged = merge_bytes(rate_config_word, wr_req_data, wr_req_strb);
  wire [31:0] spy_config_merged = merge_bytes(spy_config_word, wr_req_data, wr_req_strb);
  wire [31:0] playback_config_merged = merge_bytes(playback_config_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] decision_table_merged = merge_bytes(decision_table_reg, wr_req_data, wr_req_strb);
  wire [31:0] tp_repeat_merged = merge_bytes(tp_repeat_word, wr_req_data, wr_req_strb);

  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_length_reg      <= `EB_ORBIT_LENGTH_DEFAULT;
      veto_reg              <= `EB_VETO_DEFAULT;
      sat_code_reg          <= `EB_SAT_CODE_DEFAULT;
      decision_table_reg    <= `EB_TABLE_DEFAULT;
      ro_window_reg         <= `EB_WINDOW_DEFAULT;
      ro_pre_reg            <= `EB_PRE_DEFAULT;
      ro_latency_reg        <= `EB_RO_LATENCY_DEFAULT;
      ro_zs_reg             <= 1'b0;
      busy_level_reg        <= BUSY_LEVEL_DEFAULT;
      busy_queue_reg        <= BUSY_QUEUE_DEFAULT;
      tp_crossing_reg       <= {`EB_CROSSING_W{1'b0}};
      tp_delay_reg          <= 8'd0;
      tp_count_reg          <= 16'd0;
      tp_spacing_reg        <= 16'd0;
      rate_threshold_reg    <= RATE_THRESHOLD_DEFAULT;
      rate_gate_reg         <= RATE_GATE_DEFAULT;
      spy_source_reg        <= 1'b0;
      spy_on_accept_reg     <= 1'b0;
      spy_on_test_pulse_reg <= 1'b0;
      spy_post_reg          <= SPY_POST_DEFAULT;
      playback_enable_reg   <= 1'b0;
      playback_length_reg   <= 5'd0;
    end else if (wr_global) begin
      case (wr_word)
        WORD_ORBIT_LENGTH: begin
          orbit_length_reg <= orbit_length_merged[`EB_CROSSING_W-1:0];
        end
        WORD_VETO: begin
          veto_reg <= veto_merged[`EB_VETO_W-1:0];
        end
        WORD_SAT_CODE: begin
          sat_code_reg <= sat_code_merged[`EB_RAW_W-1:0];
        end
        WORD_DECISION_TABLE: begin
          decision_table_reg <= decision_table_merged;
        end
        WORD_READOUT_CONFIG: begin
          ro_window_reg  <= readout_config_merged[2:0];
          ro_pre_reg     <= readout_config_merged[6:4];
          ro_latency_reg <= readout_config_merged[14:8];
          ro_zs_reg      <= readout_config_merged[16];
        end
        WORD_BUSY_CONFIG: begin
          busy_level_reg <= busy_config_merged[15:0];
          busy_queue_reg <= busy_config_merged[20:16];
        end
        WORD_TP_CONFIG: begin
          tp_crossing_reg <= tp_config_merged[11:0];
          tp_delay_reg    <= tp_config_merged[23:16];
        end
        WORD_TP_REPEAT: begin
          tp_count_reg   <= tp_repeat_merged[15:0];
          tp_spacing_reg <= tp_repeat_merged[31:16];
        end
        WORD_RATE_CONFIG: begin
          rate_threshold_reg <= rate_config_merged[9:0];
          rate_gate_reg      <= rate_config_merged[31:16];
        end
        WORD_SPY_CONFIG: begin
          spy_source_reg        <= spy_config_merged[0];
          spy_on_accept_reg     <= spy_config_merged[1];
          spy_on_test_pulse_reg <= spy_config_merged[2];
          spy_post_reg          <= spy_config_merged[15:8];
        end
        WORD_PLAYBACK_CONFIG: begin
          playback_enable_reg <= playback_config_merged[0];
          playback_length_reg <= playback_config_merged[12:8];
        end
        default: begin
        end
      endcase
    end
  end

  assign orbit_length      = orbit_length_reg;
  assign veto              = veto_reg;
  assign sat_code          = sat_code_reg;
  assign decision_table    = decision_table_reg;
  assign ro_window         = ro_window_reg;
  assign ro_pre            = ro_pre_reg;
  assign ro_latency        = ro_latency_reg;
  assign ro_zs             = ro_zs_reg;
  assign busy_level        = busy_level_reg;
  assign busy_queue        = busy_queue_reg;
  assign tp_crossing       = tp_crossing_reg;
  assign tp_delay          = tp_delay_reg;
  assign tp_count          = tp_count_reg;
  assign tp_spacing        = tp_spacing_reg;
  assign rate_threshold    = rate_threshold_reg;
  assign rate_gate         = rate_gate_reg;
  assign spy_source        = spy_source_reg;
  assign spy_on_accept     = spy_on_accept_reg;
  assign spy_on_test_pulse = spy_on_test_pulse_reg;
  assign spy_post          = spy_post_reg;
  assign playback_enable   = playback_enable_reg;
  assign playback_length   = playback_length_reg;

  // live registers, commands and sticky flags
  reg [IRQ_SOURCES-1:0] irq_enable_reg;
  reg [STICKY_PULSES-1:0] sticky_reg;
  reg sticky_discard_reg;
  reg commit_request_reg;
  reg [4:0] command_reg;
  reg irq_reg;

  wire [STICKY_PULSES-1:0] sticky_set = {
    data_lost, accept_lost, overflow, crossing_error, phase_error
  };
  wire [STICKY_PULSES-1:0] sticky_clear = sticky_write ? wr_low_bits[STICKY_PULSES-1:0] : {STICKY_PULSES{1'b0}};
  wire [IRQ_SOURCES-1:0] irq_sources = {
    sticky_discard_reg, any_channel_error, any_lane_error, sticky_reg
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] irq_enable_merged = merge_bytes({24'd0, irq_enable_reg}, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_reg     <= {IRQ_SOURCES{1'b0}};
      sticky_reg         <= {STICKY_PULSES{1'b0}};
      sticky_discard_reg <= 1'b0;
      commit_request_reg <= 1'b0;
      command_reg        <= 5'd0;
      irq_reg            <= 1'b0;
    end else begin
      if (wr_global && (wr_word == WORD_IRQ_ENABLE)) begin
        irq_enable_reg <= irq_enable_merged[IRQ_SOURCES-1:0];
      end
      // a new pulse wins over a clear in the same cycle
      sticky_reg         <= (sticky_reg & ~sticky_clear) | sticky_set;
      sticky_discard_reg <= (sticky_discard_reg && !discard_clear) || learn_discard;
      commit_request_reg <= commit_write && wr_low_bits[0];
      command_reg        <= command_write ? wr_low_bits[4:0] : 5'd0;
      irq_reg            <= |(irq_sources & irq_enable_reg);
    end
  end

  assign commit_request = commit_request_reg;
  assign tp_command     = command_reg[0];
  assign spy_trigger    = command_reg[1];
  assign spy_arm        = command_reg[2];
  assign clear_flags    = command_reg[3];
  assign clear_counters = command_reg[4];
  assign irq            = irq_reg;

  // event counters, a clear wins over an increment in the same cycle
  reg [31:0] overflow_count_reg;
  reg [31:0] data_lost_count_reg;
  reg [31:0] event_count_reg;
  reg [31:0] lost_count_reg;

  always @(posedge clk) begin
    if (!rst_n || counters_clear) begin
      overflow_count_reg  <= 32'd0;
      data_lost_count_reg <= 32'd0;
      event_count_reg     <= 32'd0;
      lost_count_reg      <= 32'd0;
    end else begin
      if (overflow) begin
        overflow_count_reg <= overflow_count_reg + 32'd1;
      end
      if (data_lost) begin
        data_lost_count_reg <= data_lost_count_reg + 32'd1;
      end
      if (event_sent) begin
        event_count_reg <= event_count_reg + 32'd1;
      end
      if (accept_lost) begin
        lost_count_reg <= lost_count_reg + 32'd1;
      end
    end
  end

  // learning set-up, live
  reg learn_enable_reg;
  reg [`EB_LEARN_K_W-1:0] learn_k_reg;
  reg [CHANNELS-1:0] learn_mask_reg;
  /* verilator lint_off UNUSEDSIGNAL */
  reg [LEARN_MASK_BITS-1:0] learn_mask_next;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [31:0] learn_config_word = {20'd0, learn_k_reg, 7'd0, learn_enable_reg};
  wire [LEARN_MASK_BITS-1:0] learn_mask_words = {
    {(LEARN_MASK_BITS - CHANNELS) {1'b0}}, learn_mask_reg
  };
  wire [2:0] wr_mask_index = wr_req_addr[4:2];
  wire learn_mask_write = wr_global && (wr_word[5:3] == LEARN_MASK_PAGE);
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] learn_config_merged = merge_bytes(learn_config_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] learn_mask_merged = merge_bytes(
      learn_mask_words[{wr_mask_index, 5'd0}+:32], wr_req_data, wr_req_strb
  );

  // bits of channels beyond the build fall away here
  always @(*) begin
    learn_mask_next = learn_mask_words;
    learn_mask_next[{wr_mask_index, 5'd0}+:32] = learn_mask_merged;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_enable_reg <= 1'b0;
      learn_k_reg      <= {`EB_LEARN_K_W{1'b0}};
      learn_mask_reg   <= {CHANNELS{1'b0}};
    end else begin
      if (wr_global && (wr_word == WORD_LEARN_CONFIG)) begin
        learn_enable_reg <= learn_config_merged[0];
        learn_k_reg      <= learn_config_merged[11:8];
      end
      if (learn_mask_write) begin
        learn_mask_reg <= learn_mask_next[CHANNELS-1:0];
      end
    end
  end

  assign learn_enable = learn_enable_reg;
  assign learn_k      = learn_k_reg;
  assign learn_mask   = learn_mask_reg;

  // rate meters
  wire [15:0] rate_count;

  eb_rate_meter #(
      .NUM_SLICES(NUM_SLICES)
  ) u_rate_meter (
      .clk       (clk),
      .rst_n     (rst_n),
      .tag_79    (tag_79),
      .tower_et  (tower_et),
      .threshold (rate_threshold_reg),
      .gate      (rate_gate_reg),
      .rd_channel(rd_req_addr[11:2]),
      .rd_count  (rate_count)
  );

  // read decode and global read select, registered as the request arrives
  reg  [31:0] rd_global_reg;
  reg  [31:0] rd_global_value;
  reg  [ 1:0] cfg_wait_reg;

  // a read never looks at the writable and held bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 5:0] rd_access = access_decode(rd_req_addr);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (rd_req_addr[7:2])
      WORD_ID:              rd_global_value = ID_VALUE;
      WORD_COMMIT:          rd_global_value = {29'd0, pattern_busy, commit_holdoff, commit_pending};
      WORD_STATUS:          rd_global_value = {29'd0, all_lanes_locked, busy, synchronized};
      WORD_STICKY:          rd_global_value = {24'd0, irq_sources};
      WORD_IRQ_ENABLE:      rd_global_value = {24'd0, irq_enable_reg};
      WORD_ORBIT_COUNT:     rd_global_value = {8'd0, orbit_count};
      WORD_EVENT_NUMBER:    rd_global_value = {ecr_count, event_number};
      WORD_OVERFLOW_COUNT:  rd_global_value = overflow_count_reg;
      WORD_DATA_LOST_COUNT: rd_global_value = data_lost_count_reg;
      WORD_EVENT_COUNT:     rd_global_value = event_count_reg;
      WORD_LOST_COUNT:      rd_global_value = lost_count_reg;
      WORD_ORBIT_LENGTH:    rd_global_value = orbit_length_word;
      WORD_VETO:            rd_global_value = veto_word;
      WORD_SAT_CODE:        rd_global_value = sat_code_word;
      WORD_DECISION_TABLE:  rd_global_value = decision_table_reg;
      WORD_READOUT_CONFIG:  rd_global_value = readout_config_word;
      WORD_BUSY_CONFIG:     rd_global_value = busy_config_word;
      WORD_TP_CONFIG:       rd_global_value = tp_config_word;
      WORD_TP_REPEAT:       rd_global_value = tp_repeat_word;
      WORD_RATE_CONFIG:     rd_global_value = rate_config_word;
      WORD_SPY_CONFIG:      rd_global_value = spy_config_word;
      WORD_PLAYBACK_CONFIG: rd_global_value = playback_config_word;
      WORD_LEARN_CONFIG:    rd_global_value = learn_config_word;
      WORD_LEARN_STATUS: begin
        rd_global_value = {
          4'd0, learn_status_orbit, learn_status_channel, 6'd0, learn_installing, learn_collecting
        };
      end
      WORD_INSTALL_COUNT:   rd_global_value = install_count;
      WORD_DISCARD_COUNT:   rd_global_value = discard_count;
      WORD_TABLE_ADDR:      rd_global_value = table_addr_word;
      default: begin
        if (rd_req_addr[7:5] == LEARN_MASK_PAGE) begin
          rd_global_value = learn_mask_words[{rd_req_addr[4:2], 5'd0}+:32];
        end else begin
          rd_global_value = 32'd0;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (read_state_reg == READ_IDLE) begin
      rd_region_reg   <= rd_access[2:0];
      rd_readable_reg <= rd_access[3];
      rd_global_reg   <= rd_global_value;
    end
  end

  // configuration bus, writes first
  reg         cfg_write_reg;
  reg         cfg_read_reg;
  reg  [11:0] cfg_addr_reg;
  reg  [31:0] cfg_wdata_reg;
  reg  [ 3:0] cfg_wstrb_reg;

  wire        cfg_read_now = (read_state_reg == READ_CFG_ISSUE) && !wr_channel;

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_write_reg <= 1'b0;
      cfg_read_reg  <= 1'b0;
    end else begin
      cfg_write_reg <= wr_channel;
      cfg_read_reg  <= cfg_read_now;
    end
  end

  always @(posedge clk) begin
    if (wr_channel) begin
      cfg_addr_reg  <= {wr_req_addr[13:10], wr_req_addr[9:6], wr_req_addr[5:2]};
      cfg_wdata_reg <= wr_req_data;
      cfg_wstrb_reg <= wr_req_strb;
    end else if (cfg_read_now) begin
      cfg_addr_reg <= {rd_req_addr[13:10], rd_req_addr[9:6], rd_req_addr[5:2]};
    end
  end

  assign cfg_write = cfg_write_reg;
  assign cfg_read  = cfg_read_reg;
  assign cfg_addr  = cfg_addr_reg;
  assign cfg_wdata = cfg_wdata_reg;
  assign cfg_wstrb = cfg_wstrb_reg;

  // read back end
  reg [2:0] read_state_next;

  always @(*) begin
    read_state_next = read_state_reg;
    rd_done         = 1'b0;
    rd_error        = 1'b0;
    rd_data         = 32'd0;
    case (read_state_reg)
      READ_IDLE: begin
        if (rd_req_valid) begin
          read_state_next = READ_DECODE;
        end
      end
      READ_DECODE: begin
        if (!rd_readable_reg) begin
          rd_done         = 1'b1;
          rd_error        = 1'b1;
          read_state_next = READ_IDLE;
        end else begin
          case (rd_region_reg)
            REGION_GLOBAL: begin
              rd_done         = 1'b1;
              rd_data         = rd_global_reg;
              read_state_next = READ_IDLE;
            end
            REGION_RATE: begin
              read_state_next = READ_RATE;
            end
            REGION_CHANNEL: begin
              read_state_next = READ_CFG_ISSUE;
            end
            REGION_TABLE: begin
              if (table_g_exists) begin
                read_state_next = READ_TABLE;
              end else begin
                rd_done         = 1'b1;
                rd_error        = 1'b1;
                read_state_next = READ_IDLE;
              end
            end
            default: begin
              read_state_next = READ_PATTERN;
            end
          endcase
        end
      end
      READ_RATE: begin
        rd_done         = 1'b1;
        rd_data         = {16'd0, rate_count};
        read_state_next = READ_IDLE;
      end
      READ_CFG_ISSUE: begin
        if (cfg_read_now) begin
          read_state_next = READ_CFG_WAIT;
        end
      end
      READ_CFG_WAIT: begin
        if (cfg_wait_reg == CFG_READ_CYCLES[1:0]) begin
          rd_done         = 1'b1;
          rd_data         = cfg_rdata;
          read_state_next = READ_IDLE;
        end
      end
      READ_TABLE: begin
        if (table_ack) begin
          rd_done         = 1'b1;
          rd_data         = {{(32 - `EB_CORR_W) {table_rdata[`EB_CORR_W-1]}}, table_rdata};
          read_state_next = READ_IDLE;
        end
      end
      default: begin
        if (pattern_rsp && pattern_owner_read_reg) begin
          rd_done         = 1'b1;
          rd_data         = bp_rsp_rdata;
          read_state_next = READ_IDLE;
        end
      end
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      read_state_reg <= READ_IDLE;
      cfg_wait_reg   <= 2'd0;
    end else begin
      read_state_reg <= read_state_next;
      cfg_wait_reg   <= (read_state_reg == READ_CFG_WAIT) ? cfg_wait_reg + 2'd1 : 2'd0;
    end
  end

endmodule
