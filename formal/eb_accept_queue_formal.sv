// Formal harness of eb_accept_queue: accept order, no loss or duplication, FIFO bounds
`include "eb_defs.vh"

module eb_accept_queue_formal #(
    parameter int QUEUE_DEPTH = 4,
    parameter int RUN_DEPTH   = 4
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        ecr_strobe,
    input logic                        accept,
    input logic                        test_pulse,
    input logic [  `EB_CROSSING_W-1:0] crossing,
    input logic [     `EB_INDEX_W-1:0] index,
    input logic [    `EB_WINDOW_W-1:0] window,
    input logic [    `EB_WINDOW_W-1:0] pre,
    input logic [`EB_RO_LATENCY_W-1:0] latency,
    input logic                        zs,
    input logic                        compress,
    input logic                        epoch_tick,
    input logic                        take,
    input logic [ `EB_ECR_COUNT_W-1:0] watch_ecr  [2],
    input logic [     `EB_EVENT_W-1:0] watch_event[2]
);

  localparam int COUNT_W = `EB_RUN_COUNT_W;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Accept numbering as the timing unit does it: an ECR clears the event
  // number and steps the ECR count before an accept of the same cycle.
  logic [`EB_EVENT_W-1:0] event_count_reg;
  logic [`EB_ECR_COUNT_W-1:0] ecr_count_reg;
  logic [`EB_EVENT_W-1:0] acc_event;
  logic [`EB_ECR_COUNT_W-1:0] acc_ecr;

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

  // The consumer takes the item at the head of the order, of its own kind.
  logic item_valid;
  logic item_is_run;
  logic queue_pop;
  logic run_pop;

  assign queue_pop = take && item_valid && !item_is_run;
  assign run_pop   = take && item_valid && item_is_run;

  wire [          `EB_EVENT_W-1:0] head_event;
  wire [      `EB_ECR_COUNT_W-1:0] head_ecr;
  wire [       `EB_CROSSING_W-1:0] head_crossing;
  wire [          `EB_INDEX_W-1:0] head_index;
  wire                             head_test_pulse;
  wire [         `EB_WINDOW_W-1:0] head_window;
  wire [         `EB_WINDOW_W-1:0] head_pre;
  wire [     `EB_RO_LATENCY_W-1:0] head_latency;
  wire                             head_zs;
  wire                             head_compress;
  wire                             head_accept_lost;
  wire                             head_stale;
  wire [          `EB_EVENT_W-1:0] run_event;
  wire [      `EB_ECR_COUNT_W-1:0] run_ecr;
  wire [              COUNT_W-1:0] run_count;
  wire                             run_test_pulse;
  wire [         `EB_WINDOW_W-1:0] run_window;
  wire [         `EB_WINDOW_W-1:0] run_pre;
  wire [     `EB_RO_LATENCY_W-1:0] run_latency;
  wire                             run_zs;
  wire                             run_compress;
  wire                             run_accept_lost;
  wire [$clog2(QUEUE_DEPTH+1)-1:0] queue_count;
  wire                             overflow;
  wire                             accept_lost;

  eb_accept_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH)
  ) u_queue (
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

  // admission decision of the registered accept
  logic pending_valid;
  logic [`EB_EVENT_W-1:0] pending_event;
  logic [`EB_ECR_COUNT_W-1:0] pending_ecr;
  logic admitted;
  logic lost;

  assign pending_valid = u_queue.acc_valid_reg;
  assign pending_event = u_queue.acc_event_reg;
  assign pending_ecr = u_queue.acc_ecr_reg;
  assign admitted = u_queue.admit_queue || u_queue.admit_extend || u_queue.admit_new_run;
  assign lost = u_queue.admit_lost;

  // events leaving this cycle
  logic [`EB_EVENT_W-1:0] emitted_event;
  logic [`EB_ECR_COUNT_W-1:0] emitted_ecr;
  logic [COUNT_W-1:0] emitted_count;

  assign emitted_event = queue_pop ? head_event : run_event;
  assign emitted_ecr   = queue_pop ? head_ecr : run_ecr;
  assign emitted_count = queue_pop ? COUNT_W'(1) : run_count;

  // Two accept numbers, picked by the solver and fixed after the first
  // cycle, are followed from admission to event. Each admitted accept must
  // leave exactly once with its own number, and A before B when A was
  // admitted first.
  logic [`EB_ECR_COUNT_W-1:0] watch_ecr_reg[2];
  logic [`EB_EVENT_W-1:0] watch_event_reg[2];
  logic [3:0] in_flight_reg[2];
  logic [1:0] watch_admitted;
  logic [1:0] watch_emitted;
  logic a_before_b_reg;

  always_ff @(posedge clk) begin
    if (!started) begin
      watch_ecr_reg[0]   <= watch_ecr[0];
      watch_ecr_reg[1]   <= watch_ecr[1];
      watch_event_reg[0] <= watch_event[0];
      watch_event_reg[1] <= watch_event[1];
    end
  end

  always_comb begin
    if (started)
      assume (watch_ecr_reg[0] != watch_ecr_reg[1] || watch_event_reg[0] != watch_event_reg[1]);
  end

  always_comb begin
    for (int watched = 0; watched < 2; watched++) begin
      watch_admitted[watched] = admitted && pending_ecr == watch_ecr_reg[watched] &&
          pending_event == watch_event_reg[watched];
      watch_emitted[watched] = (queue_pop || run_pop) && emitted_ecr == watch_ecr_reg[watched] &&
          watch_event_reg[watched] - emitted_event < `EB_EVENT_W'(emitted_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_reg[0] <= '0;
      in_flight_reg[1] <= '0;
      a_before_b_reg   <= 1'b0;
    end else begin
      for (int watched = 0; watched < 2; watched++) begin
        in_flight_reg[watched] <= in_flight_reg[watched] + 4'(watch_admitted[watched]) -
            4'(watch_emitted[watched]);
      end
      if (watch_admitted[1]) a_before_b_reg <= in_flight_reg[0] != '0 && !watch_emitted[0];
      else if (watch_admitted[0] || watch_emitted[0]) a_before_b_reg <= 1'b0;
    end
  end

  // FIFO bounds and admission by the rules of the specification
  logic [$clog2(RUN_DEPTH+1)-1:0] run_fill;
  logic [$clog2(QUEUE_DEPTH+RUN_DEPTH+1)-1:0] order_count;

  logic [2:0] outcomes;

  assign outcomes = 3'(u_queue.admit_queue) + 3'(u_queue.admit_extend) + 3'(u_queue.admit_new_run) +
      3'(lost);
  assign run_fill = u_queue.run_fill_reg;
  assign order_count = u_queue.order_count_reg;

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // IV-02
`ifndef EB_FORMAL_BOUNDS_ONLY
      a_no_phantom_or_duplicate :
      assert (
          (!watch_emitted[0] || in_flight_reg[0] != '0) && (!watch_emitted[1] || in_flight_reg[1] != '0));
      a_none_left_behind :
      assert (item_valid || (in_flight_reg[0] == '0 && in_flight_reg[1] == '0));
      a_accept_order :
      assert (!(watch_emitted[1] && a_before_b_reg && in_flight_reg[0] != '0) || watch_emitted[0]);
`endif
      a_run_not_empty : assert (!run_pop || run_count != '0);

      // bounds
      a_queue_bound : assert (int'(queue_count) <= QUEUE_DEPTH);
      a_run_bound : assert (int'(run_fill) <= RUN_DEPTH);
      a_order_count : assert (int'(order_count) == int'(queue_count) + int'(run_fill));
      a_queue_no_overflow : assert (!u_queue.admit_queue || int'(queue_count) < QUEUE_DEPTH);
      a_run_no_overflow : assert (!u_queue.admit_new_run || int'(run_fill) < RUN_DEPTH);
      a_queue_no_underflow : assert (!(item_valid && !item_is_run) || queue_count != '0);
      a_run_no_underflow : assert (!(item_valid && item_is_run) || run_fill != '0);

      // admission
      a_one_outcome : assert (outcomes == (pending_valid ? 3'd1 : 3'd0));
      a_queued_when_room :
      assert (u_queue.admit_queue == (pending_valid && int'(queue_count) < QUEUE_DEPTH &&
          int'(run_fill) < RUN_DEPTH));
      a_lost_only_when_full : assert (!lost || int'(run_fill) == RUN_DEPTH);
    end
  end

  // Induction helpers: pointers and counts agree, the order FIFO holds
  // run_fill runs, each watched number is stored as often as it is in
  // flight and A sits ahead of B, and the newest run can take the next
  // accept number.
  localparam int ORDER_DEPTH = 1 << $clog2(QUEUE_DEPTH + RUN_DEPTH);
  localparam int ORDER_PTR_W = $clog2(ORDER_DEPTH);
  localparam int QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam int RUN_PTR_W = $clog2(RUN_DEPTH);

  logic [3:0] stored_runs;
  logic runs_counted;
  logic [3:0] stored[2];
  logic [3:0] place[2];
  logic [`EB_EVENT_W-1:0] offset[2];

  always_comb begin
    automatic logic [ORDER_PTR_W-1:0] order_slot = u_queue.order_rd_ptr_reg;
    automatic logic [QUEUE_PTR_W-1:0] queue_slot = u_queue.queue_rd_ptr_reg;
    automatic logic [  RUN_PTR_W-1:0] run_slot = u_queue.run_rd_ptr_reg;
    automatic logic [`EB_EVENT_W-1:0] distance;
    stored_runs  = '0;
    runs_counted = 1'b1;
    for (int watched = 0; watched < 2; watched++) begin
      stored[watched] = '0;
      place[watched]  = 4'(ORDER_DEPTH);
      offset[watched] = '0;
    end
    for (int item = 0; item < ORDER_DEPTH; item++) begin
      if (item < int'(order_count)) begin
        if (u_queue.order_is_run_mem[order_slot]) begin
          if (u_queue.run_count_mem[run_slot] == '0) runs_counted = 1'b0;
          for (int watched = 0; watched < 2; watched++) begin
            distance = watch_event_reg[watched] - u_queue.run_event_mem[run_slot];
            if (u_queue.run_ecr_mem[run_slot] == watch_ecr_reg[watched] &&
                distance < `EB_EVENT_W'(u_queue.run_count_mem[run_slot])) begin
              stored[watched] += 1'b1;
              if (place[watched] == 4'(ORDER_DEPTH)) begin
                place[watched]  = 4'(item);
                offset[watched] = distance;
              end
            end
          end
          run_slot += 1'b1;
          stored_runs += 1'b1;
        end else begin
          for (int watched = 0; watched < 2; watched++) begin
            if (u_queue.queue_ecr_mem[queue_slot] == watch_ecr_reg[watched] &&
                u_queue.queue_event_mem[queue_slot] == watch_event_reg[watched]) begin
              stored[watched] += 1'b1;
              if (place[watched] == 4'(ORDER_DEPTH)) place[watched] = 4'(item);
            end
          end
          queue_slot += 1'b1;
        end
        order_slot += 1'b1;
      end
    end
  end

  // the accept number the newest run would take next
  logic [`EB_RUN_COUNT_W-1:0] newest_count;
  logic [`EB_EVENT_W-1:0] newest_next_event;
  logic [`EB_ECR_COUNT_W-1:0] newest_ecr;
  logic [`EB_EVENT_W-1:0] next_event;
  logic [`EB_ECR_COUNT_W-1:0] next_ecr;
  logic newest_open;

  assign newest_count = u_queue.run_count_mem[u_queue.newest_ptr_reg];
  assign newest_ecr = u_queue.run_ecr_mem[u_queue.newest_ptr_reg];
  assign newest_next_event = u_queue.run_event_mem[u_queue.newest_ptr_reg] + `EB_EVENT_W'(newest_count);
  assign next_event = pending_valid ? pending_event : event_count_reg;
  assign next_ecr = pending_valid ? pending_ecr : ecr_count_reg;
  assign newest_open = u_queue.last_is_run_reg && run_fill != '0;

  logic [`EB_ECR_COUNT_W+1+2*`EB_WINDOW_W+`EB_RO_LATENCY_W+1:0] newest_key;

  assign newest_key = {
    newest_ecr,
    u_queue.run_test_pulse_mem[u_queue.newest_ptr_reg],
    u_queue.run_window_mem[u_queue.newest_ptr_reg],
    u_queue.run_pre_mem[u_queue.newest_ptr_reg],
    u_queue.run_latency_mem[u_queue.newest_ptr_reg],
    u_queue.run_zs_mem[u_queue.newest_ptr_reg],
    u_queue.run_compress_mem[u_queue.newest_ptr_reg]
  };

`ifndef EB_FORMAL_NO_HELPERS
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_pointers :
      assert (
          u_queue.queue_wr_ptr_reg == u_queue.queue_rd_ptr_reg + QUEUE_PTR_W'(queue_count) &&
          u_queue.run_wr_ptr_reg == u_queue.run_rd_ptr_reg + RUN_PTR_W'(run_fill) &&
          u_queue.order_wr_ptr_reg == u_queue.order_rd_ptr_reg + ORDER_PTR_W'(order_count));
      h_runs_in_order : assert (stored_runs == 4'(run_fill) && runs_counted);
`ifndef EB_FORMAL_BOUNDS_ONLY
      h_in_flight : assert (in_flight_reg[0] == stored[0] && in_flight_reg[1] == stored[1]);
      h_order :
      assert (!(a_before_b_reg && in_flight_reg[0] != '0 && in_flight_reg[1] != '0) ||
          place[0] < place[1] || (place[0] == place[1] && offset[0] < offset[1]));
      h_newest_next :
      assert (!newest_open || next_ecr != newest_ecr || next_event == newest_next_event);
`endif
      h_numbering :
      assert (!pending_valid || pending_ecr != ecr_count_reg ||
          event_count_reg == pending_event + 1'b1);
      h_newest :
      assert (!newest_open || (
          u_queue.newest_ptr_reg == RUN_PTR_W'(u_queue.run_wr_ptr_reg - 1'b1) &&
          u_queue.order_is_run_mem[ORDER_PTR_W'(u_queue.order_wr_ptr_reg - 1'b1)] &&
          u_queue.newest_count_reg == newest_count &&
          u_queue.newest_key_reg == newest_key));
      h_newest_closed : assert (!u_queue.last_is_run_reg || run_fill != '0 || order_count == '0);
    end
  end
`endif

  // Accept numbers are (ECR count, event number) pairs, and both counters
  // wrap, so a number can come back while an older accept with it still
  // waits, and after 256 ECRs an accept can match the ECR count of a run that
  // is still open and be counted in it under a number that is not its own.
  // EB_FORMAL_NO_NUMBER_REUSE keeps the order proof to traces where neither
  // happens; EB_FORMAL_ECR_WRAP_CASE drives the second case.
`ifdef EB_FORMAL_NO_NUMBER_REUSE
  logic [1:0] watch_pending;

  always_comb begin
    for (int watched = 0; watched < 2; watched++) begin
      watch_pending[watched] = pending_valid && pending_ecr == watch_ecr_reg[watched] &&
          pending_event == watch_event_reg[watched];
      if (started && accept && acc_ecr == watch_ecr_reg[watched] && acc_event == watch_event_reg[watched]) begin
        assume (in_flight_reg[watched] == '0 && !watch_pending[watched]);
      end
    end
    if (started && newest_open) assume (!(ecr_strobe && acc_ecr == newest_ecr));
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_pending_fresh :
      assert ((!watch_pending[0] || in_flight_reg[0] == '0) &&
          (!watch_pending[1] || in_flight_reg[1] == '0));
    end
  end
`endif

`ifdef EB_FORMAL_ECR_WRAP_CASE
  logic [8:0] cycle_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) cycle_reg <= '0;
    else if (cycle_reg != '1) cycle_reg <= cycle_reg + 1'b1;
  end

  always_comb begin
    if (started && rst_n) begin
      assume (accept == ((cycle_reg >= 9'd1 && cycle_reg <= 9'd5) || cycle_reg == 9'd268));
      assume (ecr_strobe == (cycle_reg >= 9'd10 && cycle_reg < 9'd266));
      assume (take == (cycle_reg >= 9'd270));
      assume (!test_pulse && window == 3'd5 && pre == 3'd2 && latency == 7'd40 && !zs && !compress);
      assume (watch_ecr_reg[0] == '0 && watch_event_reg[0] == 24'd5);
      assume (watch_ecr_reg[1] == '0 && watch_event_reg[1] == 24'd9);
    end
    if (started) assume (rst_n);
  end
`endif

  // reachability
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_all_full : cover (int'(queue_count) == QUEUE_DEPTH && int'(run_fill) == RUN_DEPTH);
      c_lost : cover (lost);
      c_order_in_run :
      cover (watch_emitted[1] && a_before_b_reg && run_pop && run_count > COUNT_W'(1));
      c_long_run : cover (run_pop && run_count > COUNT_W'(2));
    end
  end

endmodule
