// Formal harness of the accept queue and copy engine: each admitted accept reaches one descriptor, in order
`include "eb_defs.vh"

module eb_readout_front_formal #(
    parameter int NUM_SLICES      = 2,
    parameter int SLICES_PER_WORD = 2,
    parameter int DERAND_DEPTH    = 128,
    parameter int DERAND_ADDR_W   = 7,
    parameter int QUEUE_DEPTH     = 4,
    parameter int RUN_DEPTH       = 4
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              ecr_strobe,
    input logic                              accept,
    input logic                              test_pulse,
    input logic [        `EB_CROSSING_W-1:0] crossing,
    input logic [           `EB_INDEX_W-1:0] index,
    input logic [          `EB_WINDOW_W-1:0] window,
    input logic [          `EB_WINDOW_W-1:0] pre,
    input logic [      `EB_RO_LATENCY_W-1:0] latency,
    input logic                              zs,
    input logic                              compress,
    input logic                              epoch_tick,
    input logic [           `EB_INDEX_W-1:0] now_index,
    input logic [                       7:0] since_reset,
    input logic                              desc_space,
    input logic [$clog2(DERAND_DEPTH+1)-1:0] free_words,
    input logic [        NUM_SLICES*256-1:0] sample_row,
    input logic [        NUM_SLICES*256-1:0] result_row,
    input logic [             `EB_SET_W-1:0] set_entry,
    input logic                              pick,
    input logic                              pick_run
);

  localparam int EVENT_W = `EB_EVENT_W;
  localparam int ECR_W = `EB_ECR_COUNT_W;
  localparam int COUNT_W = `EB_RUN_COUNT_W;
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);
  localparam int RUN_PTR_W = $clog2(RUN_DEPTH);
  localparam int ORDER_DEPTH = 1 << $clog2(QUEUE_DEPTH + RUN_DEPTH);
  localparam int ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int ITEMS_W = $clog2(ORDER_DEPTH + 2);

  localparam logic [2:0] CE_RUN = 3'd1;
  localparam logic [2:0] CE_PREP = 3'd2;
  localparam logic [2:0] CE_OLDEST = 3'd3;
  localparam logic [2:0] CE_AGE = 3'd4;
  localparam logic [2:0] CE_WAIT = 3'd5;
  localparam logic [2:0] CE_COPY = 3'd6;
  localparam logic [2:0] CE_DRAIN = 3'd7;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Accept numbering as the timing unit does it: an ECR clears the event
  // number and steps the ECR count before an accept of the same cycle.
  logic [EVENT_W-1:0] event_count_reg;
  logic [  ECR_W-1:0] ecr_count_reg;
  logic [EVENT_W-1:0] acc_event;
  logic [  ECR_W-1:0] acc_ecr;

  assign acc_event = ecr_strobe ? '0 : event_count_reg;
  assign acc_ecr   = ecr_strobe ? ecr_count_reg + 1'b1 : ecr_count_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_count_reg <= '0;
      ecr_count_reg   <= '0;
    end else begin
      event_count_reg <= accept ? acc_event + 1'b1 : acc_event;
      ecr_count_reg   <= acc_ecr;
    end
  end

  // Stamped settings take the values left after clamping.
  always_comb begin
    assume (window != '0 && pre < window && latency >= 7'd16 && latency <= 7'd80);
  end

  // The descriptor FIFO gains entries only by pushes, and is empty after
  // reset, proved in eb_event_out_formal.
  logic space_held_reg;
  logic desc_push;

  always_ff @(posedge clk) space_held_reg <= !rst_n || (desc_space && !desc_push);

  always_comb begin
    if (started && rst_n && space_held_reg) assume (desc_space);
  end

  // accept queue and copy engine, wired as in eb_readout
  wire                        item_valid;
  wire                        item_is_run;
  wire [     `EB_EVENT_W-1:0] head_event;
  wire [ `EB_ECR_COUNT_W-1:0] head_ecr;
  wire [  `EB_CROSSING_W-1:0] head_crossing;
  wire [     `EB_INDEX_W-1:0] head_index;
  wire                        head_test_pulse;
  wire [    `EB_WINDOW_W-1:0] head_window;
  wire [    `EB_WINDOW_W-1:0] head_pre;
  wire [`EB_RO_LATENCY_W-1:0] head_latency;
  wire                        head_zs;
  wire                        head_compress;
  wire                        head_accept_lost;
  wire                        head_stale;
  wire                        queue_pop;
  wire [     `EB_EVENT_W-1:0] run_event;
  wire [ `EB_ECR_COUNT_W-1:0] run_ecr;
  wire [ `EB_RUN_COUNT_W-1:0] run_count;
  wire                        run_test_pulse;
  wire [    `EB_WINDOW_W-1:0] run_window;
  wire [    `EB_WINDOW_W-1:0] run_pre;
  wire [`EB_RO_LATENCY_W-1:0] run_latency;
  wire                        run_zs;
  wire                        run_compress;
  wire                        run_accept_lost;
  wire                        run_pop;
  wire [   QUEUE_COUNT_W-1:0] queue_count;
  wire                        overflow;
  wire                        accept_lost;

  eb_accept_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH)
  ) u_accept_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch_tick      (epoch_tick),
      .acc_valid       (accept),
      .acc_event       (acc_event),
      .acc_ecr         (acc_ecr),
      .acc_crossing    (crossing),
      .acc_index       (index),
      .acc_test_pulse  (test_pulse),
      .acc_window      (window),
      .acc_pre         (pre),
      .acc_latency     (latency),
      .acc_zs          (zs),
      .acc_compress    (compress),
      .item_valid      (item_valid),
      .item_is_run     (item_is_run),
      .head_event      (head_event),
      .head_ecr        (head_ecr),
      .head_crossing   (head_crossing),
      .head_index      (head_index),
      .head_test_pulse (head_test_pulse),
      .head_window     (head_window),
      .head_pre        (head_pre),
      .head_latency    (head_latency),
      .head_zs         (head_zs),
      .head_compress   (head_compress),
      .head_accept_lost(head_accept_lost),
      .head_stale      (head_stale),
      .queue_pop       (queue_pop),
      .run_event       (run_event),
      .run_ecr         (run_ecr),
      .run_count       (run_count),
      .run_test_pulse  (run_test_pulse),
      .run_window      (run_window),
      .run_pre         (run_pre),
      .run_latency     (run_latency),
      .run_zs          (run_zs),
      .run_compress    (run_compress),
      .run_accept_lost (run_accept_lost),
      .run_pop         (run_pop),
      .queue_count     (queue_count),
      .overflow        (overflow),
      .accept_lost     (accept_lost)
  );

  wire [            NUM_SLICES-1:0] rd_sample_en;
  wire [            NUM_SLICES-1:0] rd_result_en;
  wire [                       6:0] rd_row;
  wire [                       6:0] set_row;
  wire                              reserve_valid;
  wire [$clog2(DERAND_DEPTH+1)-1:0] reserve_words;
  wire                              copy_wr_valid;
  wire [         DERAND_ADDR_W-1:0] copy_wr_addr;
  wire [   SLICES_PER_WORD*256-1:0] copy_wr_data;
  wire                              desc_overflow;
  wire                              desc_data_lost;
  wire [           `EB_EVENT_W-1:0] desc_event;
  wire [       `EB_ECR_COUNT_W-1:0] desc_ecr;
  wire [        `EB_CROSSING_W-1:0] desc_crossing;
  wire [           `EB_INDEX_W-1:0] desc_central;
  wire [             `EB_SET_W-1:0] desc_set;
  wire                              desc_test_pulse;
  wire [          `EB_WINDOW_W-1:0] desc_window;
  wire [          `EB_WINDOW_W-1:0] desc_pre;
  wire [      `EB_RO_LATENCY_W-1:0] desc_latency;
  wire                              desc_zs;
  wire                              desc_compress;
  wire                              desc_accept_lost;
  wire [       `EB_RUN_COUNT_W-1:0] desc_count;
  wire [         DERAND_ADDR_W-1:0] desc_base;

  eb_copy_engine #(
      .NUM_SLICES     (NUM_SLICES),
      .SLICES_PER_WORD(SLICES_PER_WORD),
      .DERAND_DEPTH   (DERAND_DEPTH),
      .DERAND_ADDR_W  (DERAND_ADDR_W)
  ) u_copy_engine (
      .clk             (clk),
      .rst_n           (rst_n),
      .now_index       (now_index),
      .since_reset     (since_reset),
      .item_valid      (item_valid),
      .item_is_run     (item_is_run),
      .head_event      (head_event),
      .head_ecr        (head_ecr),
      .head_crossing   (head_crossing),
      .head_index      (head_index),
      .head_test_pulse (head_test_pulse),
      .head_window     (head_window),
      .head_pre        (head_pre),
      .head_latency    (head_latency),
      .head_zs         (head_zs),
      .head_compress   (head_compress),
      .head_accept_lost(head_accept_lost),
      .head_stale      (head_stale),
      .queue_pop       (queue_pop),
      .run_event       (run_event),
      .run_ecr         (run_ecr),
      .run_count       (run_count),
      .run_test_pulse  (run_test_pulse),
      .run_window      (run_window),
      .run_pre         (run_pre),
      .run_latency     (run_latency),
      .run_zs          (run_zs),
      .run_compress    (run_compress),
      .run_accept_lost (run_accept_lost),
      .run_pop         (run_pop),
      .desc_space      (desc_space),
      .free_words      (free_words),
      .reserve_valid   (reserve_valid),
      .reserve_words   (reserve_words),
      .rd_sample_en    (rd_sample_en),
      .rd_result_en    (rd_result_en),
      .rd_row          (rd_row),
      .sample_row      (sample_row),
      .result_row      (result_row),
      .set_row         (set_row),
      .set_entry       (set_entry),
      .copy_wr_valid   (copy_wr_valid),
      .copy_wr_addr    (copy_wr_addr),
      .copy_wr_data    (copy_wr_data),
      .desc_push       (desc_push),
      .desc_overflow   (desc_overflow),
      .desc_data_lost  (desc_data_lost),
      .desc_event      (desc_event),
      .desc_ecr        (desc_ecr),
      .desc_crossing   (desc_crossing),
      .desc_central    (desc_central),
      .desc_set        (desc_set),
      .desc_test_pulse (desc_test_pulse),
      .desc_window     (desc_window),
      .desc_pre        (desc_pre),
      .desc_latency    (desc_latency),
      .desc_zs         (desc_zs),
      .desc_compress   (desc_compress),
      .desc_accept_lost(desc_accept_lost),
      .desc_count      (desc_count),
      .desc_base       (desc_base)
  );

  // What the descriptor of one accept must carry
  typedef struct packed {
    logic [EVENT_W-1:0]          event_number;
    logic [ECR_W-1:0]            ecr;
    logic [`EB_CROSSING_W-1:0]   crossing;
    logic                        test_pulse;
    logic [`EB_WINDOW_W-1:0]     window;
    logic [`EB_WINDOW_W-1:0]     pre;
    logic [`EB_RO_LATENCY_W-1:0] latency;
    logic                        zs;
    logic                        compress;
    logic                        run;
  } stamp_t;

  function automatic logic holds(input stamp_t first, input logic [COUNT_W-1:0] offset,
                                 input stamp_t stamp);
    return first.event_number + EVENT_W'(offset) == stamp.event_number && first.ecr == stamp.ecr &&
        (first.run ? first.crossing == '0 : first.crossing == stamp.crossing) &&
        first.test_pulse == stamp.test_pulse && first.window == stamp.window && first.pre == stamp.pre &&
        first.latency == stamp.latency && first.zs == stamp.zs &&
        first.compress == stamp.compress && first.run == stamp.run;
  endfunction

  logic admitted_item;
  logic admit_extend;
  logic [2:0] copy_state;
  logic [ITEMS_W-1:0] order_count;
  logic [ITEMS_W-1:0] work_items;

  assign admitted_item = u_accept_queue.admit_queue || u_accept_queue.admit_new_run;
  assign admit_extend = u_accept_queue.admit_extend;
  assign copy_state = u_copy_engine.state_reg;
  assign order_count = ITEMS_W'(u_accept_queue.order_count_reg);
  assign work_items = (copy_state == CE_COPY || copy_state == CE_DRAIN) ? ITEMS_W'(1) : '0;

  stamp_t arriving;
  stamp_t described;

  assign arriving = '{
          event_number: u_accept_queue.acc_event_reg,
          ecr: u_accept_queue.acc_ecr_reg,
          crossing: u_accept_queue.acc_crossing_reg,
          test_pulse: u_accept_queue.acc_test_pulse_reg,
          window: u_accept_queue.acc_window_reg,
          pre: u_accept_queue.acc_pre_reg,
          latency: u_accept_queue.acc_latency_reg,
          zs: u_accept_queue.acc_zs_reg,
          compress: u_accept_queue.acc_compress_reg,
          run: u_accept_queue.admit_new_run || admit_extend
      };
  assign described = '{
          event_number: desc_event,
          ecr: desc_ecr,
          crossing: desc_crossing,
          test_pulse: desc_test_pulse,
          window: desc_window,
          pre: desc_pre,
          latency: desc_latency,
          zs: desc_zs,
          compress: desc_compress,
          run: desc_overflow
      };

  // Items (queue entries and runs) admitted and not yet described
  logic [ITEMS_W-1:0] items_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) items_reg <= '0;
    else items_reg <= items_reg + ITEMS_W'(admitted_item) - ITEMS_W'(desc_push);
  end

  // One accept picked by the solver at admission, followed by the number
  // of items ahead of its own and its place inside a run.
  logic watching_reg;
  logic [ITEMS_W-1:0] ahead_reg;
  logic [COUNT_W-1:0] offset_reg;
  stamp_t stamp_reg;
  logic watch_start;
  logic watched_push;

  assign watch_start  = (admitted_item || admit_extend) && pick && !watching_reg;
  assign watched_push = watching_reg && ahead_reg == '0 && desc_push;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      watching_reg <= 1'b0;
    end else if (watch_start) begin
      watching_reg <= 1'b1;
      ahead_reg    <= order_count - ITEMS_W'(admit_extend) + work_items - ITEMS_W'(desc_push);
      offset_reg   <= admit_extend ? u_accept_queue.newest_count_reg : '0;
      stamp_reg    <= arriving;
    end else if (watching_reg && desc_push) begin
      if (ahead_reg == '0) watching_reg <= 1'b0;
      else ahead_reg <= ahead_reg - 1'b1;
    end
  end

  // One run picked at its opening: we count the accepts that the rules let
  // join it, which are those admitted to a run while it is the newest run.
  logic run_watching_reg;
  logic run_newest_reg;
  logic [COUNT_W-1:0] joined_reg;
  logic [RUN_PTR_W-1:0] run_slot_reg;
  logic run_watch_start;
  logic watched_run_push;

  assign run_watch_start = u_accept_queue.admit_new_run && pick_run && !run_watching_reg;
  assign watched_run_push = run_watching_reg && run_pop && u_accept_queue.run_rd_ptr_reg == run_slot_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_watching_reg <= 1'b0;
    end else if (run_watch_start) begin
      run_watching_reg <= 1'b1;
      run_newest_reg   <= 1'b1;
      joined_reg       <= COUNT_W'(1);
      run_slot_reg     <= u_accept_queue.run_wr_ptr_reg;
    end else if (run_watching_reg) begin
      if (watched_run_push) run_watching_reg <= 1'b0;
      if (u_accept_queue.admit_new_run) run_newest_reg <= 1'b0;
      if (admit_extend && run_newest_reg) joined_reg <= joined_reg + 1'b1;
    end
  end

  always_comb begin
    if (started && rst_n) begin
      // IV-02
      a_descriptor :
      assert (!watched_push || (offset_reg < desc_count && holds(
          described, offset_reg, stamp_reg
      )));
      a_no_extra_descriptor : assert (!desc_push || items_reg != '0);
      a_items_bound : assert (items_reg <= ITEMS_W'(QUEUE_DEPTH + RUN_DEPTH + 1));
      a_run_count : assert (!watched_run_push || desc_count == joined_reg);

      // what the descriptor FIFO relies on
      a_push_space : assert (!desc_push || desc_space);
      a_descriptor_shape :
      assert (!desc_push || (desc_count != '0 && (desc_overflow || desc_count == COUNT_W'(1)) &&
          !(desc_overflow && desc_data_lost) && (!desc_overflow || desc_crossing == '0) &&
          (!(desc_overflow || desc_data_lost) || (desc_central == '0 && desc_set == '0))));
    end
  end

  // Induction helpers: the order FIFO walked from its head, the item of the
  // watched accept, the copy engine against the head, and the newest run.
  logic [3:0] stored_runs;
  logic runs_counted;
  logic watched_found;
  logic watched_ok;

  always_comb begin
    automatic logic [ORDER_PTR_W-1:0] order_slot = u_accept_queue.order_rd_ptr_reg;
    automatic logic [QUEUE_PTR_W-1:0] queue_slot = u_accept_queue.queue_rd_ptr_reg;
    automatic logic [RUN_PTR_W-1:0] run_slot = u_accept_queue.run_rd_ptr_reg;
    automatic stamp_t stored;
    automatic logic [COUNT_W-1:0] count;
    stored_runs   = '0;
    runs_counted  = 1'b1;
    watched_found = 1'b0;
    watched_ok    = 1'b1;
    for (int item = 0; item < ORDER_DEPTH; item++) begin
      if (item < int'(order_count)) begin
        if (u_accept_queue.order_is_run_mem[order_slot]) begin
          count = u_accept_queue.run_count_mem[run_slot];
          stored = '{
              event_number: u_accept_queue.run_event_mem[run_slot],
              ecr: u_accept_queue.run_ecr_mem[run_slot],
              crossing: '0,
              test_pulse: u_accept_queue.run_test_pulse_mem[run_slot],
              window: u_accept_queue.run_window_mem[run_slot],
              pre: u_accept_queue.run_pre_mem[run_slot],
              latency: u_accept_queue.run_latency_mem[run_slot],
              zs: u_accept_queue.run_zs_mem[run_slot],
              compress: u_accept_queue.run_compress_mem[run_slot],
              run: 1'b1
          };
          if (count == '0) runs_counted = 1'b0;
          if (run_watching_reg && run_slot == run_slot_reg && count != joined_reg)
            runs_counted = 1'b0;
          if (run_watching_reg && run_slot == run_slot_reg) watched_found = 1'b1;
          run_slot += 1'b1;
          stored_runs += 1'b1;
        end else begin
          count = COUNT_W'(1);
          stored = '{
              event_number: u_accept_queue.queue_event_mem[queue_slot],
              ecr: u_accept_queue.queue_ecr_mem[queue_slot],
              crossing: u_accept_queue.queue_crossing_mem[queue_slot],
              test_pulse: u_accept_queue.queue_test_pulse_mem[queue_slot],
              window: u_accept_queue.queue_window_mem[queue_slot],
              pre: u_accept_queue.queue_pre_mem[queue_slot],
              latency: u_accept_queue.queue_latency_mem[queue_slot],
              zs: u_accept_queue.queue_zs_mem[queue_slot],
              compress: u_accept_queue.queue_compress_mem[queue_slot],
              run: 1'b0
          };
          queue_slot += 1'b1;
        end
        if (watching_reg && ahead_reg == ITEMS_W'(item) + work_items &&
            !(offset_reg < count && holds(
                stored, offset_reg, stamp_reg
            )))
          watched_ok = 1'b0;
        order_slot += 1'b1;
      end
    end
  end

  stamp_t working;
  stamp_t head;

  assign working = '{
          event_number: u_copy_engine.work_event_reg,
          ecr: u_copy_engine.work_ecr_reg,
          crossing: u_copy_engine.work_crossing_reg,
          test_pulse: u_copy_engine.work_test_pulse_reg,
          window: u_copy_engine.work_window_reg,
          pre: u_copy_engine.work_pre_reg,
          latency: u_copy_engine.work_latency_reg,
          zs: u_copy_engine.work_zs_reg,
          compress: u_copy_engine.work_compress_reg,
          run: 1'b0
      };
  assign head = '{
          event_number: head_event,
          ecr: head_ecr,
          crossing: head_crossing,
          test_pulse: head_test_pulse,
          window: head_window,
          pre: head_pre,
          latency: head_latency,
          zs: head_zs,
          compress: head_compress,
          run: 1'b0
      };

  logic newest_open;
  logic [RUN_PTR_W-1:0] newest_ptr;
  logic [ECR_W-1:0] newest_ecr;
  logic [EVENT_W-1:0] newest_next_event;
  logic [ECR_W+1+2*`EB_WINDOW_W+`EB_RO_LATENCY_W+1:0] newest_key;

  assign newest_open = u_accept_queue.last_is_run_reg && u_accept_queue.run_fill_reg != '0;
  assign newest_ptr = u_accept_queue.newest_ptr_reg;
  assign newest_ecr = u_accept_queue.run_ecr_mem[newest_ptr];
  assign newest_next_event = u_accept_queue.run_event_mem[newest_ptr] +
      EVENT_W'(u_accept_queue.run_count_mem[newest_ptr]);
  assign newest_key = {
    newest_ecr,
    u_accept_queue.run_test_pulse_mem[newest_ptr],
    u_accept_queue.run_window_mem[newest_ptr],
    u_accept_queue.run_pre_mem[newest_ptr],
    u_accept_queue.run_latency_mem[newest_ptr],
    u_accept_queue.run_zs_mem[newest_ptr],
    u_accept_queue.run_compress_mem[newest_ptr]
  };

`ifndef EB_FORMAL_NO_HELPERS
  always_comb begin
    if (started && rst_n) begin
      h_items : assert (items_reg == order_count + work_items);
      h_watched : assert (!watching_reg || ahead_reg < items_reg);
      h_watched_work :
      assert (!(watching_reg && ahead_reg == '0 && work_items != '0) || (offset_reg == '0 && holds(
          working, '0, stamp_reg
      )));
      h_watched_item : assert (watched_ok);
      h_run_watched :
      assert (!run_watching_reg || (watched_found && run_newest_reg == (run_slot_reg ==
          RUN_PTR_W'(u_accept_queue.run_wr_ptr_reg - 1'b1))));
      h_runs : assert (stored_runs == 4'(u_accept_queue.run_fill_reg) && runs_counted);
      h_copy_head :
      assert ((copy_state != CE_RUN || (item_valid && item_is_run)) && (!(copy_state == CE_PREP ||
          copy_state == CE_OLDEST || copy_state == CE_AGE || copy_state == CE_WAIT) || (item_valid &&
          !item_is_run)) && (!(copy_state == CE_OLDEST || copy_state == CE_AGE || copy_state == CE_WAIT) ||
          working == head));
      h_copy_space : assert (work_items == '0 || desc_space);
      h_pointers :
      assert (int'(u_accept_queue.queue_count_reg) <= QUEUE_DEPTH &&
          int'(u_accept_queue.run_fill_reg) <= RUN_DEPTH && int'(u_accept_queue.order_count_reg) ==
          int'(u_accept_queue.queue_count_reg) + int'(u_accept_queue.run_fill_reg) &&
          u_accept_queue.queue_wr_ptr_reg == u_accept_queue.queue_rd_ptr_reg +
          QUEUE_PTR_W'(u_accept_queue.queue_count_reg) && u_accept_queue.run_wr_ptr_reg ==
          u_accept_queue.run_rd_ptr_reg + RUN_PTR_W'(u_accept_queue.run_fill_reg) &&
          u_accept_queue.order_wr_ptr_reg == u_accept_queue.order_rd_ptr_reg +
          ORDER_PTR_W'(u_accept_queue.order_count_reg));
      h_newest :
      assert (!newest_open || (newest_ptr == RUN_PTR_W'(u_accept_queue.run_wr_ptr_reg - 1'b1) &&
          u_accept_queue.order_is_run_mem[ORDER_PTR_W'(u_accept_queue.order_wr_ptr_reg - 1'b1)] &&
          u_accept_queue.newest_count_reg == u_accept_queue.run_count_mem[newest_ptr] &&
          u_accept_queue.newest_key_reg == newest_key &&
          u_accept_queue.newest_next_event_reg == newest_next_event));
      h_newest_closed :
      assert (!u_accept_queue.last_is_run_reg || u_accept_queue.run_fill_reg != '0 || order_count == '0);
    end
  end
`endif

  // reachability
  always_comb begin
    if (started && rst_n) begin
      c_all_full :
      cover (int'(u_accept_queue.queue_count_reg) == QUEUE_DEPTH && int'(u_accept_queue.run_fill_reg) == RUN_DEPTH);
      c_watched_in_run : cover (watched_push && stamp_reg.run && offset_reg == COUNT_W'(2));
      c_watched_copied : cover (watched_push && u_copy_engine.take_done);
      c_watched_data_lost : cover (watched_push && desc_data_lost);
      c_run_of_three : cover (watched_run_push && joined_reg == COUNT_W'(3));
    end
  end

endmodule
