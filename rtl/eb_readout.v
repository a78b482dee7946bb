`include "eb_defs.vh"

// Triggered readout. The pipeline memory keeps 128 crossings of sample and
// result words, accepts wait in order in the accept queue and the run FIFO,
// the copy engine moves each window into the derandomizer, and the output
// stage formats the events on the AXI4-Stream port. This level holds the
// reset history used by the window checks, the busy logic and the wiring.
module eb_readout #(
    parameter NUM_SLICES  = 16,
    parameter QUEUE_DEPTH = 16,
    parameter RUN_DEPTH   = 64
) (
    input wire clk,
    input wire rst_n,

    // Of tag_0 only the phase, index and commit fields are used.
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [            `EB_TAG_W-1:0] tag_0,
    /* verilator lint_on UNUSEDSIGNAL */
    input wire [            `EB_TAG_W-1:0] tag_24,
    input wire [            `EB_TAG_W-1:0] tag_79,
    input wire [NUM_SLICES*`EB_LANE_W-1:0] sample_word,
    input wire [NUM_SLICES*`EB_LANE_W-1:0] result_word,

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

    input wire [15:0] busy_level,
    input wire [ 4:0] busy_queue,

    output wire [`EB_AXIS_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,

    output wire busy,
    output wire overflow,
    output wire accept_lost,
    output wire data_lost,
    output wire event_sent
);

  // derandomizer organization
  localparam SLICES_PER_WORD = (NUM_SLICES >= 16) ? 4 : 2;
  localparam DERAND_WIDTH = SLICES_PER_WORD * 256;
  localparam DERAND_DEPTH = 128 * NUM_SLICES / SLICES_PER_WORD;
  localparam DERAND_ADDR_W = $clog2(DERAND_DEPTH);
  localparam WORDS_W = $clog2(DERAND_DEPTH + 1);
  localparam BEATS_PER_WORD = DERAND_WIDTH / `EB_AXIS_W;
  localparam BEAT_SHIFT = $clog2(BEATS_PER_WORD);
  localparam DESC_DEPTH = 16;
  localparam QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);

  localparam integer BUSY_LEVEL_BEATS = (DERAND_DEPTH * BEATS_PER_WORD * 3) / 4;
  localparam [15:0] BUSY_LEVEL_DEFAULT = BUSY_LEVEL_BEATS[15:0];
  localparam [4:0] BUSY_QUEUE_DEFAULT = 5'd12;

  generate
    if ((DERAND_DEPTH & (DERAND_DEPTH - 1)) != 0) begin : g_bad_slices
      // Derandomizer addresses wrap as plain binary counters.
      eb_readout_derand_depth_not_power_of_two u_parameter_error ();
    end
  endgenerate

  // reset history, aligned with tag_0
  wire [`EB_PHASE_W-1:0] now_phase = tag_0[`EB_TAG_PHASE];
  wire [`EB_INDEX_W-1:0] now_index = tag_0[`EB_TAG_INDEX];
  wire epoch_tick = (now_phase == {`EB_PHASE_W{1'b0}}) && (now_index[9:0] == 10'd0);
  wire [`EB_PHASE_W-1:0] result_phase = tag_79[`EB_TAG_PHASE];

  // The index restarts from 0 with the readout and steps on every crossing,
  // also on the one that the first BCR cuts short and that never shows phase
  // 14, so up to 255 it is the count of crossings since reset.
  reg index_far_reg;
  reg [7:0] rows_written_reg;
  wire [7:0] since_reset = index_far_reg ? 8'hFF : now_index[7:0];

  always @(posedge clk) begin
    if (!rst_n) begin
      index_far_reg    <= 1'b0;
      rows_written_reg <= 8'd0;
    end else begin
      if (now_index[7:0] == 8'hFF) begin
        index_far_reg <= 1'b1;
      end
      if (tag_79[`EB_TAG_VALID] && (result_phase == `EB_PHASES - 1) && !rows_written_reg[7]) begin
        rows_written_reg <= rows_written_reg + 1'b1;
      end
    end
  end

  // busy settings, active from the commit crossing
  reg [15:0] busy_level_reg;
  reg [ 4:0] busy_queue_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_level_reg <= BUSY_LEVEL_DEFAULT;
      busy_queue_reg <= BUSY_QUEUE_DEFAULT;
    end else if (tag_0[`EB_TAG_COMMIT] && (now_phase == {`EB_PHASE_W{1'b0}})) begin
      busy_level_reg <= busy_level;
      busy_queue_reg <= busy_queue;
    end
  end

  // accept queue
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
  wire                        run_waiting;

  eb_accept_queue #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .RUN_DEPTH  (RUN_DEPTH)
  ) u_accept_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .epoch_tick      (epoch_tick),
      .acc_valid       (acc_valid),
      .acc_event       (acc_event),
      .acc_ecr         (acc_ecr),
      .acc_crossing    (acc_crossing),
      .acc_index       (acc_index),
      .acc_test_pulse  (acc_test_pulse),
      .acc_window      (acc_window),
      .acc_pre         (acc_pre),
      .acc_latency     (acc_latency),
      .acc_zs          (acc_zs),
      .acc_compress    (acc_compress),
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
      .run_waiting     (run_waiting),
      .overflow        (overflow),
      .accept_lost     (accept_lost)
  );

  // pipeline memory
  wire [    NUM_SLICES-1:0] rd_sample_en;
  wire [    NUM_SLICES-1:0] rd_result_en;
  wire [               6:0] rd_row;
  wire [NUM_SLICES*256-1:0] sample_row;
  wire [NUM_SLICES*256-1:0] result_row;
  wire [               6:0] set_row;
  wire [     `EB_SET_W-1:0] set_entry;
  wire                      mode_entry;

  eb_pipe_mem #(
      .NUM_SLICES(NUM_SLICES)
  ) u_pipe_mem (
      .clk         (clk),
      .tag_24      (tag_24),
      .tag_79      (tag_79),
      .sample_word (sample_word),
      .result_word (result_word),
      .rd_sample_en(rd_sample_en),
      .rd_result_en(rd_result_en),
      .rd_row      (rd_row),
      .sample_row  (sample_row),
      .result_row  (result_row),
      .set_row     (set_row),
      .set_entry   (set_entry),
      .mode_entry  (mode_entry)
  );

  // copy engine
  wire                        desc_space;
  wire [         WORDS_W-1:0] free_words;
  wire [         WORDS_W-1:0] used_words;
  wire                        reserve_valid;
  wire [         WORDS_W-1:0] reserve_words;
  wire                        copy_wr_valid;
  wire [   DERAND_ADDR_W-1:0] copy_wr_addr;
  wire [    DERAND_WIDTH-1:0] copy_wr_data;
  wire                        desc_push;
  wire                        desc_overflow;
  wire                        desc_data_lost;
  wire [     `EB_EVENT_W-1:0] desc_event;
  wire [ `EB_ECR_COUNT_W-1:0] desc_ecr;
  wire [  `EB_CROSSING_W-1:0] desc_crossing;
  wire [     `EB_INDEX_W-1:0] desc_central;
  wire [       `EB_SET_W-1:0] desc_set;
  wire                        desc_mode;
  wire                        desc_test_pulse;
  wire [    `EB_WINDOW_W-1:0] desc_window;
  wire [    `EB_WINDOW_W-1:0] desc_pre;
  wire [`EB_RO_LATENCY_W-1:0] desc_latency;
  wire                        desc_zs;
  wire                        desc_compress;
  wire                        desc_accept_lost;
  wire [ `EB_RUN_COUNT_W-1:0] desc_count;
  wire [   DERAND_ADDR_W-1:0] desc_base;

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
      .mode_entry      (mode_entry),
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
      .desc_mode       (desc_mode),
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

  // derandomizer
  wire                     rd_req;
  wire [DERAND_ADDR_W-1:0] rd_addr;
  wire                     rd_grant;
  wire [ DERAND_WIDTH-1:0] rd_data;
  wire                     release_valid;
  wire [              3:0] release_words;

  eb_derand #(
      .DEPTH     (DERAND_DEPTH),
      .WIDTH     (DERAND_WIDTH),
      .ADDR_WIDTH(DERAND_ADDR_W)
  ) u_derand (
      .clk          (clk),
      .rst_n        (rst_n),
      .copy_wr_valid(copy_wr_valid),
      .copy_wr_addr (copy_wr_addr),
      .copy_wr_data (copy_wr_data),
      .rd_req       (rd_req),
      .rd_addr      (rd_addr),
      .rd_grant     (rd_grant),
      .rd_data      (rd_data),
      .reserve_valid(reserve_valid),
      .reserve_words(reserve_words),
      .release_valid(release_valid),
      .release_words(release_words),
      .free_words   (free_words),
      .used_words   (used_words)
  );

  // output stage
  wire [`EB_AXIS_W-1:0] out_tdata;
  wire                  out_tvalid;
  wire                  out_tlast;

  eb_event_out #(
      .NUM_SLICES     (NUM_SLICES),
      .SLICES_PER_WORD(SLICES_PER_WORD),
      .DERAND_ADDR_W  (DERAND_ADDR_W),
      .DESC_DEPTH     (DESC_DEPTH)
  ) u_event_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .desc_push       (desc_push),
      .desc_overflow   (desc_overflow),
      .desc_data_lost  (desc_data_lost),
      .desc_event      (desc_event),
      .desc_ecr        (desc_ecr),
      .desc_crossing   (desc_crossing),
      .desc_central    (desc_central),
      .desc_set        (desc_set),
      .desc_mode       (desc_mode),
      .desc_test_pulse (desc_test_pulse),
      .desc_window     (desc_window),
      .desc_pre        (desc_pre),
      .desc_latency    (desc_latency),
      .desc_zs         (desc_zs),
      .desc_compress   (desc_compress),
      .desc_accept_lost(desc_accept_lost),
      .desc_count      (desc_count),
      .desc_base       (desc_base),
      .desc_space      (desc_space),
      .rd_req          (rd_req),
      .rd_addr         (rd_addr),
      .rd_grant        (rd_grant),
      .rd_data         (rd_data),
      .release_valid   (release_valid),
      .release_words   (release_words),
      .m_axis_tdata    (out_tdata),
      .m_axis_tvalid   (out_tvalid),
      .m_axis_tready   (m_axis_tready),
      .m_axis_tlast    (out_tlast),
      .event_sent      (event_sent),
      .data_lost       (data_lost)
  );

  assign m_axis_tdata  = out_tdata;
  assign m_axis_tvalid = out_tvalid;
  assign m_axis_tlast  = out_tlast;

  // busy
  wire [WORDS_W+BEAT_SHIFT-1:0] fill_beats = {used_words, {BEAT_SHIFT{1'b0}}};
  reg                           busy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg <= 1'b1;
    end else begin
      busy_reg <= !rows_written_reg[7] || ({{(32 - WORDS_W - BEAT_SHIFT) {1'b0}}, fill_beats} >= {16'h0000, busy_level_reg}) ||
          ({{(32 - QUEUE_COUNT_W) {1'b0}}, queue_count} >= {27'd0, busy_queue_reg}) || run_waiting;
    end
  end

  assign busy = busy_reg;

endmodule
