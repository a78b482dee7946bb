// Accept numbering and serialization. External and internal accepts are
// stamped in the cycle they arrive, external first and after any ECR of the
// same cycle, and wait in a small FIFO that sends one accept per cycle.
`include "eb_defs.vh"

module eb_timing_accept (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        external_accept,
    input  wire                        internal_accept,
    input  wire                        ecr,
    input  wire [  `EB_CROSSING_W-1:0] crossing,
    input  wire [     `EB_INDEX_W-1:0] index,
    input  wire [    `EB_WINDOW_W-1:0] window,
    input  wire [    `EB_WINDOW_W-1:0] pre,
    input  wire [`EB_RO_LATENCY_W-1:0] latency,
    input  wire                        zs,
    input  wire                        compress,
    output wire                        acc_valid,
    output wire [     `EB_EVENT_W-1:0] acc_event,
    output wire [ `EB_ECR_COUNT_W-1:0] acc_ecr,
    output wire [  `EB_CROSSING_W-1:0] acc_crossing,
    output wire [     `EB_INDEX_W-1:0] acc_index,
    output wire                        acc_test_pulse,
    output wire [    `EB_WINDOW_W-1:0] acc_window,
    output wire [    `EB_WINDOW_W-1:0] acc_pre,
    output wire [`EB_RO_LATENCY_W-1:0] acc_latency,
    output wire                        acc_zs,
    output wire                        acc_compress,
    output wire [     `EB_EVENT_W-1:0] event_number,
    output wire [ `EB_ECR_COUNT_W-1:0] ecr_count
);

  // entry layout, most significant first
  localparam ENTRY_W = `EB_EVENT_W + `EB_ECR_COUNT_W + `EB_CROSSING_W + `EB_INDEX_W + 1 +
      2 * `EB_WINDOW_W + `EB_RO_LATENCY_W + 2;
  localparam FIFO_DEPTH = 4;
  localparam PTR_W = 2;

  reg [`EB_EVENT_W-1:0] event_reg;
  reg [`EB_ECR_COUNT_W-1:0] ecr_reg;

  reg [ENTRY_W-1:0] entry_reg[0:FIFO_DEPTH-1];
  reg [PTR_W-1:0] write_ptr_reg;
  reg [PTR_W-1:0] read_ptr_reg;
  reg [PTR_W:0] level_reg;

  reg out_valid_reg;
  reg [ENTRY_W-1:0] out_entry_reg;

  // Numbering, ECR first. Both increments are formed from the register
  // alone, so the strobes only steer multiplexers.
  wire [`EB_EVENT_W-1:0] event_plus_one = event_reg + 1'b1;
  wire [`EB_EVENT_W-1:0] event_plus_two = event_reg + {{(`EB_EVENT_W - 2) {1'b0}}, 2'd2};
  wire [`EB_ECR_COUNT_W-1:0] ecr_now = ecr ? ecr_reg + 1'b1 : ecr_reg;
  wire [`EB_EVENT_W-1:0] event_base = ecr ? {`EB_EVENT_W{1'b0}} : event_reg;
  reg [`EB_EVENT_W-1:0] internal_event;
  reg [`EB_EVENT_W-1:0] event_next;

  always @(*) begin
    if (ecr) begin
      internal_event = {{(`EB_EVENT_W - 1) {1'b0}}, external_accept};
      event_next = {
        {(`EB_EVENT_W - 2) {1'b0}},
        external_accept && internal_accept,
        external_accept ^ internal_accept
      };
    end else begin
      internal_event = external_accept ? event_plus_one : event_reg;
      case ({
        external_accept, internal_accept
      })
        2'b00:   event_next = event_reg;
        2'b11:   event_next = event_plus_two;
        default: event_next = event_plus_one;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      event_reg <= {`EB_EVENT_W{1'b0}};
      ecr_reg   <= {`EB_ECR_COUNT_W{1'b0}};
    end else begin
      event_reg <= event_next;
      ecr_reg   <= ecr_now;
    end
  end

  wire [ENTRY_W-1:0] external_entry = {
    event_base, ecr_now, crossing, index, 1'b0, window, pre, latency, zs, compress
  };
  wire [ENTRY_W-1:0] internal_entry = {
    internal_event, ecr_now, crossing, index, 1'b1, window, pre, latency, zs, compress
  };

  // FIFO, up to two pushes and one pop per cycle
  wire pop = (level_reg != {(PTR_W + 1) {1'b0}});
  wire [PTR_W-1:0] internal_ptr = write_ptr_reg + {{(PTR_W - 1) {1'b0}}, external_accept};
  wire [PTR_W:0] push_count = {{PTR_W{1'b0}}, external_accept} + {{PTR_W{1'b0}}, internal_accept};

  always @(posedge clk) begin
    if (external_accept) begin
      entry_reg[write_ptr_reg] <= external_entry;
    end
    if (internal_accept) begin
      entry_reg[internal_ptr] <= internal_entry;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {PTR_W{1'b0}};
      read_ptr_reg <= {PTR_W{1'b0}};
      level_reg <= {(PTR_W + 1) {1'b0}};
      out_valid_reg <= 1'b0;
      out_entry_reg <= {ENTRY_W{1'b0}};
    end else begin
      write_ptr_reg <= write_ptr_reg + push_count[PTR_W-1:0];
      level_reg <= level_reg + push_count - {{PTR_W{1'b0}}, pop};
      out_valid_reg <= pop;
      if (pop) begin
        read_ptr_reg  <= read_ptr_reg + 1'b1;
        out_entry_reg <= entry_reg[read_ptr_reg];
      end
    end
  end

  assign {acc_event, acc_ecr, acc_crossing, acc_index, acc_test_pulse, acc_window, acc_pre,
      acc_latency, acc_zs, acc_compress} = out_entry_reg;
  assign acc_valid = out_valid_reg;
  assign event_number = event_reg;
  assign ecr_count = ecr_reg;

endmodule
