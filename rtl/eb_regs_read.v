// Read side of the register file. The address of a read is decoded as it
// arrives, global words are answered from registers in the next cycle, and
// other regions wait for the rate meter, the configuration bus, the
// bunch-pattern port or the table port.
`include "eb_defs.vh"

module eb_regs_read #(
    parameter NUM_SLICES = 16,
    parameter [31:0] ID_VALUE = 32'd0
) (
    input wire clk,
    input wire rst_n,

    input  wire        rd_req_valid,
    input  wire [15:0] rd_req_addr,
    output reg         rd_done,
    output reg         rd_error,
    output reg  [31:0] rd_data,
    output wire        rd_readable,
    output wire        read_idle,
    output wire        read_pattern,
    output wire        read_cfg_issue,
    output wire        read_cfg_set,
    output wire        read_table_decode,
    output wire        read_table_wait,

    input wire [          31:0] rd_shadow_value,
    input wire [          31:0] rd_status_value,
    input wire [          31:0] rd_table_value,
    input wire [          15:0] rate_count,
    input wire                  cfg_read_now,
    input wire [          31:0] cfg_rdata,
    input wire                  pattern_read_done,
    input wire [          31:0] bp_rsp_rdata,
    input wire                  table_g_exists,
    input wire                  table_ack,
    input wire [`EB_CORR_W-1:0] table_rdata,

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
    input wire [`EB_ORBIT_COUNT_W-1:0] orbit_count,
    input wire [      `EB_EVENT_W-1:0] event_number,
    input wire [  `EB_ECR_COUNT_W-1:0] ecr_count,
    input wire                         learn_collecting,
    input wire                         learn_installing,
    input wire                         learn_settled,
    input wire [  `EB_CHANNEL_G_W-1:0] learn_status_channel,
    input wire [   `EB_CROSSING_W-1:0] learn_status_orbit,
    input wire [                 31:0] install_count,
    input wire [                 31:0] discard_count
);

  localparam CFG_READ_CYCLES = `EB_CFG_READ_LATENCY + 1;

  // register words (address bits 7:2)
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_COMMIT = 6'd1;
  localparam [5:0] WORD_STATUS = 6'd2;
  localparam [5:0] WORD_ORBIT_COUNT = 6'd6;
  localparam [5:0] WORD_EVENT_NUMBER = 6'd7;
  localparam [5:0] WORD_LEARN_STATUS = 6'd29;
  localparam [5:0] WORD_INSTALL_COUNT = 6'd30;
  localparam [5:0] WORD_DISCARD_COUNT = 6'd31;

  // address regions
  localparam [2:0] REGION_GLOBAL = 3'd0;
  localparam [2:0] REGION_RATE = 3'd1;
  localparam [2:0] REGION_CHANNEL = 3'd2;
  localparam [2:0] REGION_TABLE = 3'd4;
  localparam [2:0] REGION_SET = 3'd5;

  // read back-end states
  localparam [2:0] READ_IDLE = 3'd0;
  localparam [2:0] READ_DECODE = 3'd1;
  localparam [2:0] READ_RATE = 3'd2;
  localparam [2:0] READ_CFG_ISSUE = 3'd3;
  localparam [2:0] READ_CFG_WAIT = 3'd4;
  localparam [2:0] READ_PATTERN = 3'd5;
  localparam [2:0] READ_TABLE = 3'd6;

  reg  [ 2:0] read_state_reg;
  reg  [ 2:0] rd_region_reg;
  reg         rd_readable_reg;

  // read decode and global read select, registered as the request arrives
  reg  [31:0] rd_global_reg;
  reg  [31:0] rd_global_value;
  reg  [ 1:0] cfg_wait_reg;

  // a read never looks at the writable and held bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 5:0] rd_access;
  /* verilator lint_on UNUSEDSIGNAL */

  eb_regs_map #(
      .NUM_SLICES(NUM_SLICES)
  ) u_read_map (
      .address(rd_req_addr),
      .access (rd_access)
  );

  // words kept by the register units answer zero unless addressed
  always @(*) begin
    case (rd_req_addr[7:2])
      WORD_ID:            rd_global_value = ID_VALUE;
      WORD_COMMIT:        rd_global_value = {29'd0, pattern_busy, commit_holdoff, commit_pending};
      WORD_STATUS:        rd_global_value = {29'd0, all_lanes_locked, busy, synchronized};
      WORD_ORBIT_COUNT:   rd_global_value = {8'd0, orbit_count};
      WORD_EVENT_NUMBER:  rd_global_value = {ecr_count, event_number};
      WORD_LEARN_STATUS: begin
        rd_global_value = {
          4'd0,
          learn_status_orbit,
          learn_status_channel,
          5'd0,
          learn_settled,
          learn_installing,
          learn_collecting
        };
      end
      WORD_INSTALL_COUNT: rd_global_value = install_count;
      WORD_DISCARD_COUNT: rd_global_value = discard_count;
      default:            rd_global_value = rd_shadow_value | rd_status_value | rd_table_value;
    endcase
  end


  always @(posedge clk) begin
    if (read_state_reg == READ_IDLE) begin
      rd_region_reg   <= rd_access[2:0];
      rd_readable_reg <= rd_access[3];
      rd_global_reg   <= rd_global_value;
    end
  end

  assign rd_readable       = rd_readable_reg;
  assign read_idle         = (read_state_reg == READ_IDLE);
  assign read_pattern      = (read_state_reg == READ_PATTERN);
  assign read_cfg_issue    = (read_state_reg == READ_CFG_ISSUE);
  assign read_cfg_set      = (rd_region_reg == REGION_SET);
  assign read_table_decode = (read_state_reg == READ_DECODE) && (rd_region_reg == REGION_TABLE);
  assign read_table_wait   = (read_state_reg == READ_TABLE);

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
            REGION_CHANNEL, REGION_SET: begin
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
        if (pattern_read_done) begin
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
