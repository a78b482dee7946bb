`include "eb_defs.vh"

// Copy engine of the readout. It takes the items of the accept queue in
// accept order. A run becomes one descriptor, and a queued accept is checked
// against the age and reset history of its window rows and then either sent
// as a data-lost event or copied into the derandomizer. A copy starts only
// once the whole event fits and a descriptor slot is free, runs without a
// stall, and pushes its descriptor with the last word written.
module eb_copy_engine #(
    parameter NUM_SLICES      = 16,
    parameter SLICES_PER_WORD = 4,
    parameter DERAND_DEPTH    = 512,
    parameter DERAND_ADDR_W   = 9
) (
    input wire clk,
    input wire rst_n,

    input wire [`EB_INDEX_W-1:0] now_index,
    input wire [            7:0] since_reset,

    input wire item_valid,
    input wire item_is_run,

    input  wire [     `EB_EVENT_W-1:0] head_event,
    input  wire [ `EB_ECR_COUNT_W-1:0] head_ecr,
    input  wire [  `EB_CROSSING_W-1:0] head_crossing,
    input  wire [     `EB_INDEX_W-1:0] head_index,
    input  wire                        head_test_pulse,
    input  wire [    `EB_WINDOW_W-1:0] head_window,
    input  wire [    `EB_WINDOW_W-1:0] head_pre,
    input  wire [`EB_RO_LATENCY_W-1:0] head_latency,
    input  wire                        head_zs,
    input  wire                        head_compress,
    input  wire                        head_accept_lost,
    input  wire                        head_stale,
    output wire                        queue_pop,

    input  wire [     `EB_EVENT_W-1:0] run_event,
    input  wire [ `EB_ECR_COUNT_W-1:0] run_ecr,
    input  wire [ `EB_RUN_COUNT_W-1:0] run_count,
    input  wire                        run_test_pulse,
    input  wire [    `EB_WINDOW_W-1:0] run_window,
    input  wire [    `EB_WINDOW_W-1:0] run_pre,
    input  wire [`EB_RO_LATENCY_W-1:0] run_latency,
    input  wire                        run_zs,
    input  wire                        run_compress,
    input  wire                        run_accept_lost,
    output wire                        run_pop,

    input  wire                              desc_space,
    input  wire [$clog2(DERAND_DEPTH+1)-1:0] free_words,
    output wire                              reserve_valid,
    output wire [$clog2(DERAND_DEPTH+1)-1:0] reserve_words,

    output wire [    NUM_SLICES-1:0] rd_sample_en,
    output wire [    NUM_SLICES-1:0] rd_result_en,
    output wire [               6:0] rd_row,
    input  wire [NUM_SLICES*256-1:0] sample_row,
    input  wire [NUM_SLICES*256-1:0] result_row,
    output wire [               6:0] set_row,
    input  wire [     `EB_SET_W-1:0] set_entry,
    input  wire                      mode_entry,

    output wire                           copy_wr_valid,
    output wire [      DERAND_ADDR_W-1:0] copy_wr_addr,
    output wire [SLICES_PER_WORD*256-1:0] copy_wr_data,

    output wire                        desc_push,
    output wire                        desc_overflow,
    output wire                        desc_data_lost,
    output wire [     `EB_EVENT_W-1:0] desc_event,
    output wire [ `EB_ECR_COUNT_W-1:0] desc_ecr,
    output wire [  `EB_CROSSING_W-1:0] desc_crossing,
    output wire [     `EB_INDEX_W-1:0] desc_central,
    output wire [       `EB_SET_W-1:0] desc_set,
    output wire                        desc_mode,
    output wire                        desc_test_pulse,
    output wire [    `EB_WINDOW_W-1:0] desc_window,
    output wire [    `EB_WINDOW_W-1:0] desc_pre,
    output wire [`EB_RO_LATENCY_W-1:0] desc_latency,
    output wire                        desc_zs,
    output wire                        desc_compress,
    output wire                        desc_accept_lost,
    output wire [ `EB_RUN_COUNT_W-1:0] desc_count,
    output wire [   DERAND_ADDR_W-1:0] desc_base
);

  localparam ROW_W = 256;
  localparam WORD_W = SLICES_PER_WORD * ROW_W;
  localparam GROUPS = NUM_SLICES / SLICES_PER_WORD;
  localparam GROUP_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam WORDS_W = $clog2(DERAND_DEPTH + 1);
  localparam integer LAST_GROUP_INDEX = GROUPS - 1;
  localparam [GROUP_W-1:0] LAST_GROUP = LAST_GROUP_INDEX[GROUP_W-1:0];
  localparam integer GROUPS_INDEX = GROUPS;
  localparam [WORDS_W-1:0] GROUP_COUNT = GROUPS_INDEX[WORDS_W-1:0];

  // A copy reads for at most 8 words per group and two cycles of issue
  // pipeline after the age used for the decision was sampled. Every crossing
  // boundary in that time ages the oldest row by one, and a row may be read
  // up to 128 crossings old.
  localparam COPY_SPAN_CYCLES = 8 * GROUPS + 2;
  localparam integer AGE_LIMIT_CROSSINGS = `EB_PIPE_DEPTH - (COPY_SPAN_CYCLES + `EB_PHASES - 1) / `EB_PHASES;
  localparam [`EB_INDEX_W-1:0] AGE_LIMIT = AGE_LIMIT_CROSSINGS[`EB_INDEX_W-1:0];

  localparam [2:0] CE_IDLE = 3'd0;
  localparam [2:0] CE_RUN = 3'd1;
  localparam [2:0] CE_PREP = 3'd2;
  localparam [2:0] CE_OLDEST = 3'd3;
  localparam [2:0] CE_AGE = 3'd4;
  localparam [2:0] CE_WAIT = 3'd5;
  localparam [2:0] CE_COPY = 3'd6;
  localparam [2:0] CE_DRAIN = 3'd7;

  reg [2:0] state_reg;

  // accept being copied
  reg [`EB_EVENT_W-1:0] work_event_reg;
  reg [`EB_ECR_COUNT_W-1:0] work_ecr_reg;
  reg [`EB_CROSSING_W-1:0] work_crossing_reg;
  reg [`EB_INDEX_W-1:0] work_index_reg;
  reg work_test_pulse_reg;
  reg [`EB_WINDOW_W-1:0] work_window_reg;
  reg [`EB_WINDOW_W-1:0] work_pre_reg;
  reg [`EB_RO_LATENCY_W-1:0] work_latency_reg;
  reg work_zs_reg;
  reg work_compress_reg;
  reg work_accept_lost_reg;
  reg [`EB_RO_LATENCY_W:0] work_span_reg;
  reg [`EB_INDEX_W-1:0] work_central_reg;
  reg [`EB_SET_W-1:0] work_set_reg;
  reg work_mode_reg;
  reg [`EB_INDEX_W-1:0] work_oldest_reg;
  reg [WORDS_W-1:0] work_words_reg;
  reg [DERAND_ADDR_W-1:0] work_base_reg;
  reg [`EB_INDEX_W-1:0] age_reg;
  reg [7:0] since_reg;

  // copy sequence
  reg [GROUP_W-1:0] step_group_reg;
  reg [`EB_WINDOW_W-1:0] step_row_reg;
  reg [6:0] step_address_reg;
  reg [DERAND_ADDR_W-1:0] step_write_reg;
  reg [DERAND_ADDR_W-1:0] write_ptr_reg;

  // decision
  wire window_lost = head_stale || (age_reg > AGE_LIMIT) || (age_reg > {{(`EB_INDEX_W - 8) {1'b0}}, since_reg});
  wire room = desc_space && (free_words >= work_words_reg);
  wire take_run = (state_reg == CE_RUN) && desc_space;
  wire take_lost = (state_reg == CE_WAIT) && window_lost && desc_space;
  wire take_copy = (state_reg == CE_WAIT) && !window_lost && room;
  wire step_result = (step_row_reg == work_window_reg);
  wire step_last = step_result && (step_group_reg == LAST_GROUP);

  // issue, read and write stages
  reg issue_valid_reg;
  reg issue_result_reg;
  reg [GROUP_W-1:0] issue_group_reg;
  reg [6:0] issue_row_reg;
  reg issue_last_reg;
  reg [DERAND_ADDR_W-1:0] issue_write_reg;

  reg read_valid_reg;
  reg read_result_reg;
  reg [GROUP_W-1:0] read_group_reg;
  reg read_last_reg;
  reg [DERAND_ADDR_W-1:0] read_write_reg;

  reg write_valid_reg;
  reg write_last_reg;
  reg [DERAND_ADDR_W-1:0] write_addr_reg;
  reg [WORD_W-1:0] write_data_reg;

  wire take_done = (state_reg == CE_DRAIN) && write_valid_reg && write_last_reg;

  // state
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= CE_IDLE;
    end else begin
      case (state_reg)
        CE_IDLE: begin
          if (item_valid) begin
            state_reg <= item_is_run ? CE_RUN : CE_PREP;
          end
        end
        CE_RUN: begin
          if (take_run) begin
            state_reg <= CE_IDLE;
          end
        end
        CE_PREP: state_reg <= CE_OLDEST;
        CE_OLDEST: state_reg <= CE_AGE;
        CE_AGE: state_reg <= CE_WAIT;
        CE_WAIT: begin
          if (take_lost) begin
            state_reg <= CE_IDLE;
          end else if (take_copy) begin
            state_reg <= CE_COPY;
          end
        end
        CE_COPY: begin
          if (step_last) begin
            state_reg <= CE_DRAIN;
          end
        end
        CE_DRAIN: begin
          if (take_done) begin
            state_reg <= CE_IDLE;
          end
        end
        default: state_reg <= CE_IDLE;
      endcase
    end
  end

  // window arithmetic
  always @(posedge clk) begin
    if (state_reg == CE_PREP) begin
      work_event_reg <= head_event;
      work_ecr_reg <= head_ecr;
      work_crossing_reg <= head_crossing;
      work_index_reg <= head_index;
      work_test_pulse_reg <= head_test_pulse;
      work_window_reg <= head_window;
      work_pre_reg <= head_pre;
      work_latency_reg <= head_latency;
      work_zs_reg <= head_zs;
      work_compress_reg <= head_compress;
      work_accept_lost_reg <= head_accept_lost;
      work_span_reg        <= {1'b0, head_latency} + {{(`EB_RO_LATENCY_W - `EB_WINDOW_W + 1) {1'b0}}, head_pre};
      work_central_reg <= head_index - {{(`EB_INDEX_W - `EB_RO_LATENCY_W) {1'b0}}, head_latency};
    end
    if (state_reg == CE_OLDEST) begin
      work_oldest_reg <= work_index_reg - {{(`EB_INDEX_W - `EB_RO_LATENCY_W - 1) {1'b0}}, work_span_reg};
      work_words_reg <= ({{(WORDS_W - `EB_WINDOW_W) {1'b0}}, work_window_reg} + 1'b1) * GROUP_COUNT;
    end
    age_reg   <= now_index - work_oldest_reg;
    since_reg <= since_reset;
    // The ring entry of the central row reads valid from CE_AGE on. It is
    // rewritten only after the oldest row has aged past the limit, so a take
    // that passes the age check never sees the set of a later crossing.
    if (take_copy) begin
      work_base_reg <= write_ptr_reg;
      work_set_reg  <= set_entry;
      work_mode_reg <= mode_entry;
    end
  end

  // derandomizer write pointer
  always @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= {DERAND_ADDR_W{1'b0}};
    end else if (take_copy) begin
      write_ptr_reg <= write_ptr_reg + work_words_reg[DERAND_ADDR_W-1:0];
    end
  end

  // copy steps, W sample rows then the result row of each group
  always @(posedge clk) begin
    if (take_copy) begin
      step_group_reg   <= {GROUP_W{1'b0}};
      step_row_reg     <= {`EB_WINDOW_W{1'b0}};
      step_address_reg <= work_oldest_reg[6:0];
      step_write_reg   <= write_ptr_reg;
    end else if (state_reg == CE_COPY) begin
      step_write_reg <= step_write_reg + 1'b1;
      if (step_result) begin
        step_group_reg   <= step_group_reg + 1'b1;
        step_row_reg     <= {`EB_WINDOW_W{1'b0}};
        step_address_reg <= work_oldest_reg[6:0];
      end else begin
        step_row_reg     <= step_row_reg + 1'b1;
        step_address_reg <= step_address_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      issue_valid_reg <= 1'b0;
      read_valid_reg  <= 1'b0;
      write_valid_reg <= 1'b0;
    end else begin
      issue_valid_reg <= (state_reg == CE_COPY);
      read_valid_reg  <= issue_valid_reg;
      write_valid_reg <= read_valid_reg;
    end
  end

  always @(posedge clk) begin
    issue_result_reg <= step_result;
    issue_group_reg  <= step_group_reg;
    issue_row_reg    <= step_result ? work_central_reg[6:0] : step_address_reg;
    issue_last_reg   <= step_last;
    issue_write_reg  <= step_write_reg;

    read_result_reg  <= issue_result_reg;
    read_group_reg   <= issue_group_reg;
    read_last_reg    <= issue_last_reg;
    read_write_reg   <= issue_write_reg;

    write_last_reg   <= read_last_reg;
    write_addr_reg   <= read_write_reg;
  end

  // read data of the group, one column per slice
  genvar slice;
  genvar column;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_read_enable
      localparam integer SLICE_GROUP_INDEX = slice / SLICES_PER_WORD;
      localparam [GROUP_W-1:0] SLICE_GROUP = SLICE_GROUP_INDEX[GROUP_W-1:0];

      assign rd_sample_en[slice] = issue_valid_reg && !issue_result_reg && (issue_group_reg == SLICE_GROUP);
      assign rd_result_en[slice] = issue_valid_reg && issue_result_reg && (issue_group_reg == SLICE_GROUP);
    end

    for (column = 0; column < SLICES_PER_WORD; column = column + 1) begin : g_column
      wire [ROW_W-1:0] sample_column = sample_row[(read_group_reg*SLICES_PER_WORD+column)*ROW_W+:ROW_W];
      wire [ROW_W-1:0] result_column = result_row[(read_group_reg*SLICES_PER_WORD+column)*ROW_W+:ROW_W];

      always @(posedge clk) begin
        if (read_valid_reg) begin
          write_data_reg[column*ROW_W+:ROW_W] <= read_result_reg ? result_column : sample_column;
        end
      end
    end
  endgenerate

  assign rd_row           = issue_row_reg;
  assign set_row          = work_central_reg[6:0];

  assign queue_pop        = take_lost || take_copy;
  assign run_pop          = take_run;
  assign reserve_valid    = take_copy;
  assign reserve_words    = work_words_reg;

  assign copy_wr_valid    = write_valid_reg;
  assign copy_wr_addr     = write_addr_reg;
  assign copy_wr_data     = write_data_reg;

  // descriptor
  assign desc_push        = take_run || take_lost || take_done;
  assign desc_overflow    = take_run;
  assign desc_data_lost   = take_lost;
  assign desc_event       = take_run ? run_event : work_event_reg;
  assign desc_ecr         = take_run ? run_ecr : work_ecr_reg;
  assign desc_crossing    = take_run ? {`EB_CROSSING_W{1'b0}} : work_crossing_reg;
  assign desc_central     = (take_run || take_lost) ? {`EB_INDEX_W{1'b0}} : work_central_reg;
  assign desc_set         = (take_run || take_lost) ? {`EB_SET_W{1'b0}} : work_set_reg;
  assign desc_mode        = (take_run || take_lost) ? 1'b0 : work_mode_reg;
  assign desc_test_pulse  = take_run ? run_test_pulse : work_test_pulse_reg;
  assign desc_window      = take_run ? run_window : work_window_reg;
  assign desc_pre         = take_run ? run_pre : work_pre_reg;
  assign desc_latency     = take_run ? run_latency : work_latency_reg;
  assign desc_zs          = take_run ? run_zs : work_zs_reg;
  assign desc_compress    = take_run ? run_compress : work_compress_reg;
  assign desc_accept_lost = take_run ? run_accept_lost : work_accept_lost_reg;
  assign desc_count       = take_run ? run_count : {{(`EB_RUN_COUNT_W - 1) {1'b0}}, 1'b1};
  assign desc_base        = work_base_reg;

endmodule
