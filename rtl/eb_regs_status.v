// Commands, sticky flags, the interrupt and the event counters. Pulses from
// the chip set the sticky flags and step the counters, and a flag or counter
// cleared in the cycle of a new pulse keeps the pulse.
`include "eb_defs.vh"

module eb_regs_status (
    input wire clk,
    input wire rst_n,

    input  wire        wr_global,
    input  wire [ 5:0] wr_word,
    input  wire [31:0] wr_req_data,
    input  wire [ 3:0] wr_req_strb,
    input  wire [ 5:0] rd_word,
    output wire [31:0] rd_value,

    input wire phase_error,
    input wire crossing_error,
    input wire overflow,
    input wire accept_lost,
    input wire data_lost,
    input wire event_sent,
    input wire any_lane_error,
    input wire any_channel_error,
    input wire learn_discard,

    output wire commit_request,
    output wire tp_command,
    output wire spy_trigger,
    output wire spy_arm,
    output wire clear_flags,
    output wire clear_counters,
    output wire irq
);

  // register words (address bits 7:2)
  localparam [5:0] WORD_COMMIT = 6'd1;
  localparam [5:0] WORD_STICKY = 6'd3;
  localparam [5:0] WORD_IRQ_ENABLE = 6'd4;
  localparam [5:0] WORD_COMMAND = 6'd5;
  localparam [5:0] WORD_OVERFLOW_COUNT = 6'd8;
  localparam [5:0] WORD_DATA_LOST_COUNT = 6'd9;
  localparam [5:0] WORD_EVENT_COUNT = 6'd10;
  localparam [5:0] WORD_LOST_COUNT = 6'd11;

  // sticky flags set by pulses, bits 4:0 of STICKY
  localparam STICKY_PULSES = 5;
  localparam IRQ_SOURCES = 8;

  `include "eb_merge_bytes.vh"

  // write actions
  wire [4:0] wr_low_bits = wr_req_strb[0] ? wr_req_data[4:0] : 5'd0;

  wire commit_write = wr_global && (wr_word == WORD_COMMIT);
  wire sticky_write = wr_global && (wr_word == WORD_STICKY);
  wire command_write = wr_global && (wr_word == WORD_COMMAND);
  wire counters_clear = command_write && wr_low_bits[4];
  wire discard_clear = sticky_write && wr_req_strb[0] && wr_req_data[`EB_STICKY_LEARN_DISCARD];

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

  // read select, zero for words kept elsewhere
  reg [31:0] read_value;

  always @(*) begin
    case (rd_word)
      WORD_STICKY:          read_value = {24'd0, irq_sources};
      WORD_IRQ_ENABLE:      read_value = {24'd0, irq_enable_reg};
      WORD_OVERFLOW_COUNT:  read_value = overflow_count_reg;
      WORD_DATA_LOST_COUNT: read_value = data_lost_count_reg;
      WORD_EVENT_COUNT:     read_value = event_count_reg;
      WORD_LOST_COUNT:      read_value = lost_count_reg;
      default:              read_value = 32'd0;
    endcase
  end

  assign rd_value = read_value;

endmodule
