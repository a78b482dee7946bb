`include "eb_defs.vh"

// Accept queue and overflow-run FIFO of the readout, kept in accept order.
// An accept is registered once and then admitted to the queue, counted in the
// newest run, started as a new run or lost, by the rules of the readout
// specification. A one-bit order FIFO records whether each item is a queue
// entry or a run, so the copy engine takes both kinds in accept order.
module eb_accept_queue #(
    parameter QUEUE_DEPTH = 16,
    parameter RUN_DEPTH   = 64
) (
    input wire clk,
    input wire rst_n,

    input wire epoch_tick,

    input wire                        acc_valid,
    input wire [     `EB_EVENT_W-1:0] acc_event,
    input wire [ `EB_ECR_COUNT_W-1:0] acc_ecr,
    input wire [  `EB_CROSSING_W-1:0] acc_crossing,
    input wire [     `EB_INDEX_W-1:0] acc_index,
    input wire                        acc_test_pulse,
    input wire [    `EB_WINDOW_W-1:0] acc_window,
    input wire [    `EB_WINDOW_W-1:0] acc_pre,
    input wire [`EB_RO_LATENCY_W-1:0] acc_latency,
    input wire                        acc_zs,
    input wire                        acc_compress,

    output wire item_valid,
    output wire item_is_run,

    output wire [     `EB_EVENT_W-1:0] head_event,
    output wire [ `EB_ECR_COUNT_W-1:0] head_ecr,
    output wire [  `EB_CROSSING_W-1:0] head_crossing,
    output wire [     `EB_INDEX_W-1:0] head_index,
    output wire                        head_test_pulse,
    output wire [    `EB_WINDOW_W-1:0] head_window,
    output wire [    `EB_WINDOW_W-1:0] head_pre,
    output wire [`EB_RO_LATENCY_W-1:0] head_latency,
    output wire                        head_zs,
    output wire                        head_compress,
    output wire                        head_accept_lost,
    output wire                        head_stale,
    input  wire                        queue_pop,

    output wire [     `EB_EVENT_W-1:0] run_event,
    output wire [ `EB_ECR_COUNT_W-1:0] run_ecr,
    output wire [ `EB_RUN_COUNT_W-1:0] run_count,
    output wire                        run_test_pulse,
    output wire [    `EB_WINDOW_W-1:0] run_window,
    output wire [    `EB_WINDOW_W-1:0] run_pre,
    output wire [`EB_RO_LATENCY_W-1:0] run_latency,
    output wire                        run_zs,
    output wire                        run_compress,
    output wire                        run_accept_lost,
    input  wire                        run_pop,

    output wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count,
    output wire                             run_waiting,

    output wire overflow,
    output wire accept_lost
);

  localparam QUEUE_PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam RUN_PTR_W = (RUN_DEPTH > 1) ? $clog2(RUN_DEPTH) : 1;
  localparam RUN_COUNT_W = $clog2(RUN_DEPTH + 1);
  // The order FIFO is rounded up to a power of two so that its pointers
  // never address past the end.
  localparam ORDER_DEPTH = 1 << $clog2(QUEUE_DEPTH + RUN_DEPTH);
  localparam ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam ORDER_COUNT_W = $clog2(ORDER_DEPTH + 1);
  localparam KEY_W = `EB_ECR_COUNT_W + 1 + 2 * `EB_WINDOW_W + `EB_RO_LATENCY_W + 2;
  localparam integer QUEUE_LAST_INDEX = QUEUE_DEPTH - 1;
  localparam integer RUN_LAST_INDEX = RUN_DEPTH - 1;
  localparam integer ORDER_LAST_INDEX = ORDER_DEPTH - 1;
  localparam [QUEUE_PTR_W-1:0] QUEUE_LAST = QUEUE_LAST_INDEX[QUEUE_PTR_W-1:0];
  localparam [RUN_PTR_W-1:0] RUN_LAST = RUN_LAST_INDEX[RUN_PTR_W-1:0];
  localparam [ORDER_PTR_W-1:0] ORDER_LAST = ORDER_LAST_INDEX[ORDER_PTR_W-1:0];
  localparam integer QUEUE_DEPTH_INDEX = QUEUE_DEPTH;
  localparam integer RUN_DEPTH_INDEX = RUN_DEPTH;
  localparam [QUEUE_COUNT_W-1:0] QUEUE_FULL = QUEUE_DEPTH_INDEX[QUEUE_COUNT_W-1:0];
  localparam [RUN_COUNT_W-1:0] RUN_FULL = RUN_DEPTH_INDEX[RUN_COUNT_W-1:0];
  localparam [`EB_RUN_COUNT_W-1:0] RUN_COUNT_MAX = {`EB_RUN_COUNT_W{1'b1}};
  localparam [1:0] EPOCH_STALE = 2'd2;

  generate
    if (RUN_DEPTH < 2) begin : g_bad_run_depth
      // A run at the head of the order could then still grow while the copy
      // engine takes it.
      eb_accept_queue_run_depth_below_two u_parameter_error ();
    end
  endgenerate

  // registered accept
  reg                        acc_valid_reg;
  reg [     `EB_EVENT_W-1:0] acc_event_reg;
  reg [ `EB_ECR_COUNT_W-1:0] acc_ecr_reg;
  reg [  `EB_CROSSING_W-1:0] acc_crossing_reg;
  reg [     `EB_INDEX_W-1:0] acc_index_reg;
  reg                        acc_test_pulse_reg;
  reg [    `EB_WINDOW_W-1:0] acc_window_reg;
  reg [    `EB_WINDOW_W-1:0] acc_pre_reg;
  reg [`EB_RO_LATENCY_W-1:0] acc_latency_reg;
  reg                        acc_zs_reg;
  reg                        acc_compress_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      acc_valid_reg <= 1'b0;
    end else begin
      acc_valid_reg <= acc_valid;
    end
  end

  always @(posedge clk) begin
    acc_event_reg      <= acc_event;
    acc_ecr_reg        <= acc_ecr;
    acc_crossing_reg   <= acc_crossing;
    acc_index_reg      <= acc_index;
    acc_test_pulse_reg <= acc_test_pulse;
    acc_window_reg     <= acc_window;
    acc_pre_reg        <= acc_pre;
    acc_latency_reg    <= acc_latency;
    acc_zs_reg         <= acc_zs;
    acc_compress_reg   <= acc_compress;
  end

  // queue storage
  reg [`EB_EVENT_W-1:0] queue_event_mem[0:QUEUE_DEPTH-1];
  reg [`EB_ECR_COUNT_W-1:0] queue_ecr_mem[0:QUEUE_DEPTH-1];
  reg [`EB_CROSSING_W-1:0] queue_crossing_mem[0:QUEUE_DEPTH-1];
  reg [`EB_INDEX_W-1:0] queue_index_mem[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_test_pulse_mem;
  reg [`EB_WINDOW_W-1:0] queue_window_mem[0:QUEUE_DEPTH-1];
  reg [`EB_WINDOW_W-1:0] queue_pre_mem[0:QUEUE_DEPTH-1];
  reg [`EB_RO_LATENCY_W-1:0] queue_latency_mem[0:QUEUE_DEPTH-1];
  reg [QUEUE_DEPTH-1:0] queue_zs_mem;
  reg [QUEUE_DEPTH-1:0] queue_compress_mem;
  reg [QUEUE_DEPTH-1:0] queue_accept_lost_mem;
  reg [1:0] queue_epoch_reg[0:QUEUE_DEPTH-1];

  reg [QUEUE_PTR_W-1:0] queue_rd_ptr_reg;
  reg [QUEUE_PTR_W-1:0] queue_wr_ptr_reg;
  reg [QUEUE_COUNT_W-1:0] queue_count_reg;

  // run storage
  reg [`EB_EVENT_W-1:0] run_event_mem[0:RUN_DEPTH-1];
  reg [`EB_ECR_COUNT_W-1:0] run_ecr_mem[0:RUN_DEPTH-1];
  reg [`EB_RUN_COUNT_W-1:0] run_count_mem[0:RUN_DEPTH-1];
  reg [RUN_DEPTH-1:0] run_test_pulse_mem;
  reg [`EB_WINDOW_W-1:0] run_window_mem[0:RUN_DEPTH-1];
  reg [`EB_WINDOW_W-1:0] run_pre_mem[0:RUN_DEPTH-1];
  reg [`EB_RO_LATENCY_W-1:0] run_latency_mem[0:RUN_DEPTH-1];
  reg [RUN_DEPTH-1:0] run_zs_mem;
  reg [RUN_DEPTH-1:0] run_compress_mem;
  reg [RUN_DEPTH-1:0] run_accept_lost_mem;

  reg [RUN_PTR_W-1:0] run_rd_ptr_reg;
  reg [RUN_PTR_W-1:0] run_wr_ptr_reg;
  reg [RUN_COUNT_W-1:0] run_fill_reg;

  // newest run, kept beside the FIFO for the extension test
  reg [RUN_PTR_W-1:0] newest_ptr_reg;
  reg [KEY_W-1:0] newest_key_reg;
  reg [`EB_RUN_COUNT_W-1:0] newest_count_reg;
  reg [`EB_EVENT_W-1:0] newest_next_event_reg;
  reg last_is_run_reg;
  reg lost_pending_reg;

  // order of items
  reg [ORDER_DEPTH-1:0] order_is_run_mem;
  reg [ORDER_PTR_W-1:0] order_rd_ptr_reg;
  reg [ORDER_PTR_W-1:0] order_wr_ptr_reg;
  reg [ORDER_COUNT_W-1:0] order_count_reg;

  // admission
  wire [KEY_W-1:0] acc_key = {
    acc_ecr_reg,
    acc_test_pulse_reg,
    acc_window_reg,
    acc_pre_reg,
    acc_latency_reg,
    acc_zs_reg,
    acc_compress_reg
  };
  wire queue_has_room = (queue_count_reg != QUEUE_FULL);
  wire run_has_room = (run_fill_reg != RUN_FULL);
  // The event number must follow the run's last one and must not be 0: after
  // 256 ECRs the ECR count alone would match a run opened in an older epoch.
  wire number_follows = (acc_event_reg == newest_next_event_reg) && (acc_event_reg != {`EB_EVENT_W{1'b0}});
  wire run_extendable = last_is_run_reg && (run_fill_reg != {RUN_COUNT_W{1'b0}}) && (newest_key_reg == acc_key) &&
      number_follows && (newest_count_reg != RUN_COUNT_MAX);

  wire admit_queue = acc_valid_reg && queue_has_room && run_has_room;
  wire admit_extend = acc_valid_reg && !(queue_has_room && run_has_room) && run_extendable;
  wire admit_new_run = acc_valid_reg && !(queue_has_room && run_has_room) && !run_extendable && run_has_room;
  wire admit_lost = acc_valid_reg && !(queue_has_room && run_has_room) && !run_extendable && !run_has_room;

  // queue
  integer entry;

  always @(posedge clk) begin
    if (admit_queue) begin
      queue_event_mem[queue_wr_ptr_reg]       <= acc_event_reg;
      queue_ecr_mem[queue_wr_ptr_reg]         <= acc_ecr_reg;
      queue_crossing_mem[queue_wr_ptr_reg]    <= acc_crossing_reg;
      queue_index_mem[queue_wr_ptr_reg]       <= acc_index_reg;
      queue_test_pulse_mem[queue_wr_ptr_reg]  <= acc_test_pulse_reg;
      queue_window_mem[queue_wr_ptr_reg]      <= acc_window_reg;
      queue_pre_mem[queue_wr_ptr_reg]         <= acc_pre_reg;
      queue_latency_mem[queue_wr_ptr_reg]     <= acc_latency_reg;
      queue_zs_mem[queue_wr_ptr_reg]          <= acc_zs_reg;
      queue_compress_mem[queue_wr_ptr_reg]    <= acc_compress_reg;
      queue_accept_lost_mem[queue_wr_ptr_reg] <= lost_pending_reg;
    end
  end

  // An entry counts the 1024-crossing epochs it has seen. After two it is
  // older than any window can be, and its 12-bit age may already have
  // wrapped, so it is marked stale.
  always @(posedge clk) begin
    for (entry = 0; entry < QUEUE_DEPTH; entry = entry + 1) begin
      if (admit_queue && (queue_wr_ptr_reg == entry[QUEUE_PTR_W-1:0])) begin
        queue_epoch_reg[entry] <= 2'd0;
      end else if (epoch_tick && (queue_epoch_reg[entry] != EPOCH_STALE)) begin
        queue_epoch_reg[entry] <= queue_epoch_reg[entry] + 2'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      queue_rd_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_wr_ptr_reg <= {QUEUE_PTR_W{1'b0}};
      queue_count_reg  <= {QUEUE_COUNT_W{1'b0}};
    end else begin
      if (admit_queue) begin
        queue_wr_ptr_reg <= (queue_wr_ptr_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_wr_ptr_reg + 1'b1;
      end
      if (queue_pop) begin
        queue_rd_ptr_reg <= (queue_rd_ptr_reg == QUEUE_LAST) ? {QUEUE_PTR_W{1'b0}} : queue_rd_ptr_reg + 1'b1;
      end
      if (admit_queue && !queue_pop) begin
        queue_count_reg <= queue_count_reg + 1'b1;
      end else if (!admit_queue && queue_pop) begin
        queue_count_reg <= queue_count_reg - 1'b1;
      end
    end
  end

  // runs
  always @(posedge clk) begin
    if (admit_new_run) begin
      run_event_mem[run_wr_ptr_reg]       <= acc_event_reg;
      run_ecr_mem[run_wr_ptr_reg]         <= acc_ecr_reg;
      run_count_mem[run_wr_ptr_reg]       <= {{(`EB_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
      run_test_pulse_mem[run_wr_ptr_reg]  <= acc_test_pulse_reg;
      run_window_mem[run_wr_ptr_reg]      <= acc_window_reg;
      run_pre_mem[run_wr_ptr_reg]         <= acc_pre_reg;
      run_latency_mem[run_wr_ptr_reg]     <= acc_latency_reg;
      run_zs_mem[run_wr_ptr_reg]          <= acc_zs_reg;
      run_compress_mem[run_wr_ptr_reg]    <= acc_compress_reg;
      run_accept_lost_mem[run_wr_ptr_reg] <= lost_pending_reg;
    end else if (admit_extend) begin
      run_count_mem[newest_ptr_reg] <= newest_count_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (admit_new_run) begin
      newest_key_reg <= acc_key;
    end
    if (admit_new_run) begin
      newest_count_reg <= {{(`EB_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
    end else if (admit_extend) begin
      newest_count_reg <= newest_count_reg + 1'b1;
    end
    if (admit_new_run || admit_extend) begin
      newest_next_event_reg <= acc_event_reg + 1'b1;
    end
  end

  // A lost accept counts as the newest item in accept order, so the run
  // before it is closed and the next admitted accept carries the flag.
  always @(posedge clk) begin
    if (!rst_n) begin
      run_rd_ptr_reg   <= {RUN_PTR_W{1'b0}};
      run_wr_ptr_reg   <= {RUN_PTR_W{1'b0}};
      run_fill_reg     <= {RUN_COUNT_W{1'b0}};
      newest_ptr_reg   <= {RUN_PTR_W{1'b0}};
      last_is_run_reg  <= 1'b0;
      lost_pending_reg <= 1'b0;
    end else begin
      if (admit_new_run) begin
        newest_ptr_reg <= run_wr_ptr_reg;
        run_wr_ptr_reg <= (run_wr_ptr_reg == RUN_LAST) ? {RUN_PTR_W{1'b0}} : run_wr_ptr_reg + 1'b1;
      end
      if (run_pop) begin
        run_rd_ptr_reg <= (run_rd_ptr_reg == RUN_LAST) ? {RUN_PTR_W{1'b0}} : run_rd_ptr_reg + 1'b1;
      end
      if (admit_new_run && !run_pop) begin
        run_fill_reg <= run_fill_reg + 1'b1;
      end else if (!admit_new_run && run_pop) begin
        run_fill_reg <= run_fill_reg - 1'b1;
      end

      if (admit_new_run || admit_extend) begin
        last_is_run_reg <= 1'b1;
      end else if (admit_queue || admit_lost) begin
        last_is_run_reg <= 1'b0;
      end

      if (admit_lost) begin
        lost_pending_reg <= 1'b1;
      end else if (admit_queue || admit_new_run) begin
        lost_pending_reg <= 1'b0;
      end
    end
  end

  // order
  always @(posedge clk) begin
    if (admit_queue || admit_new_run) begin
      order_is_run_mem[order_wr_ptr_reg] <= admit_new_run;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      order_rd_ptr_reg <= {ORDER_PTR_W{1'b0}};
      order_wr_ptr_reg <= {ORDER_PTR_W{1'b0}};
      order_count_reg  <= {ORDER_COUNT_W{1'b0}};
    end else begin
      if (admit_queue || admit_new_run) begin
        order_wr_ptr_reg <= (order_wr_ptr_reg == ORDER_LAST) ? {ORDER_PTR_W{1'b0}} : order_wr_ptr_reg + 1'b1;
      end
      if (queue_pop || run_pop) begin
        order_rd_ptr_reg <= (order_rd_ptr_reg == ORDER_LAST) ? {ORDER_PTR_W{1'b0}} : order_rd_ptr_reg + 1'b1;
      end
      if ((admit_queue || admit_new_run) && !(queue_pop || run_pop)) begin
        order_count_reg <= order_count_reg + 1'b1;
      end else if (!(admit_queue || admit_new_run) && (queue_pop || run_pop)) begin
        order_count_reg <= order_count_reg - 1'b1;
      end
    end
  end

  // status pulses
  reg overflow_reg;
  reg accept_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      overflow_reg    <= 1'b0;
      accept_lost_reg <= 1'b0;
    end else begin
      overflow_reg    <= admit_new_run || admit_extend;
      accept_lost_reg <= admit_lost;
    end
  end

  // outputs
  assign item_valid       = (order_count_reg != {ORDER_COUNT_W{1'b0}});
  assign item_is_run      = order_is_run_mem[order_rd_ptr_reg];

  assign head_event       = queue_event_mem[queue_rd_ptr_reg];
  assign head_ecr         = queue_ecr_mem[queue_rd_ptr_reg];
  assign head_crossing    = queue_crossing_mem[queue_rd_ptr_reg];
  assign head_index       = queue_index_mem[queue_rd_ptr_reg];
  assign head_test_pulse  = queue_test_pulse_mem[queue_rd_ptr_reg];
  assign head_window      = queue_window_mem[queue_rd_ptr_reg];
  assign head_pre         = queue_pre_mem[queue_rd_ptr_reg];
  assign head_latency     = queue_latency_mem[queue_rd_ptr_reg];
  assign head_zs          = queue_zs_mem[queue_rd_ptr_reg];
  assign head_compress    = queue_compress_mem[queue_rd_ptr_reg];
  assign head_accept_lost = queue_accept_lost_mem[queue_rd_ptr_reg];
  assign head_stale       = (queue_epoch_reg[queue_rd_ptr_reg] == EPOCH_STALE);

  assign run_event        = run_event_mem[run_rd_ptr_reg];
  assign run_ecr          = run_ecr_mem[run_rd_ptr_reg];
  assign run_count        = run_count_mem[run_rd_ptr_reg];
  assign run_test_pulse   = run_test_pulse_mem[run_rd_ptr_reg];
  assign run_window       = run_window_mem[run_rd_ptr_reg];
  assign run_pre          = run_pre_mem[run_rd_ptr_reg];
  assign run_latency      = run_latency_mem[run_rd_ptr_reg];
  assign run_zs           = run_zs_mem[run_rd_ptr_reg];
  assign run_compress     = run_compress_mem[run_rd_ptr_reg];
  assign run_accept_lost  = run_accept_lost_mem[run_rd_ptr_reg];

  assign queue_count      = queue_count_reg;
  assign run_waiting      = (run_fill_reg != {RUN_COUNT_W{1'b0}});
  assign overflow         = overflow_reg;
  assign accept_lost      = accept_lost_reg;

endmodule
