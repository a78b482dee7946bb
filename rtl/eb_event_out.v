`include "eb_defs.vh"

// Output stage of the readout. Descriptors wait in a small FIFO in accept
// order, and for each one the sequencer sends the two header beats, the
// records and the trailer. A run descriptor repeats the empty event once per
// counted accept. A loader reads the derandomizer rows of one slice at a time
// into one of two slice buffers, so the next slice loads while the record
// stage turns the other buffer into channel records, one record per cycle.
module eb_event_out #(
    parameter NUM_SLICES      = 16,
    parameter SLICES_PER_WORD = 4,
    parameter DERAND_ADDR_W   = 9,
    parameter DESC_DEPTH      = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire                        desc_push,
    input  wire                        desc_overflow,
    input  wire                        desc_data_lost,
    input  wire [     `EB_EVENT_W-1:0] desc_event,
    input  wire [ `EB_ECR_COUNT_W-1:0] desc_ecr,
    input  wire [  `EB_CROSSING_W-1:0] desc_crossing,
    input  wire [     `EB_INDEX_W-1:0] desc_central,
    input  wire [       `EB_SET_W-1:0] desc_set,
    input  wire                        desc_mode,
    input  wire                        desc_test_pulse,
    input  wire [    `EB_WINDOW_W-1:0] desc_window,
    input  wire [    `EB_WINDOW_W-1:0] desc_pre,
    input  wire [`EB_RO_LATENCY_W-1:0] desc_latency,
    input  wire                        desc_zs,
    input  wire                        desc_compress,
    input  wire                        desc_accept_lost,
    input  wire [ `EB_RUN_COUNT_W-1:0] desc_count,
    input  wire [   DERAND_ADDR_W-1:0] desc_base,
    output wire                        desc_space,

    output wire                           rd_req,
    output wire [      DERAND_ADDR_W-1:0] rd_addr,
    input  wire                           rd_grant,
    input  wire [SLICES_PER_WORD*256-1:0] rd_data,
    output wire                           release_valid,
    output wire [                    3:0] release_words,

    output wire [`EB_AXIS_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast,

    output wire event_sent,
    output wire data_lost
);

  localparam SLOT_W = 16;
  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam ROW_W = 256;
  localparam BUFFER_ROW_W = CHANNELS * SLOT_W;
  localparam ROWS = 8;
  localparam SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam COLUMN_W = (SLICES_PER_WORD > 1) ? $clog2(SLICES_PER_WORD) : 1;
  localparam DESC_PTR_W = $clog2(DESC_DEPTH);
  localparam DESC_COUNT_W = $clog2(DESC_DEPTH + 1);
  localparam integer DESC_LAST_INDEX = DESC_DEPTH - 1;
  localparam integer LAST_SLICE_INDEX = NUM_SLICES - 1;
  localparam integer LAST_COLUMN_INDEX = SLICES_PER_WORD - 1;
  localparam [DESC_PTR_W-1:0] DESC_LAST = DESC_LAST_INDEX[DESC_PTR_W-1:0];
  localparam [DESC_COUNT_W-1:0] DESC_FULL = DESC_DEPTH;
  localparam [SLICE_W-1:0] LAST_SLICE = LAST_SLICE_INDEX[SLICE_W-1:0];
  localparam [COLUMN_W-1:0] LAST_COLUMN = LAST_COLUMN_INDEX[COLUMN_W-1:0];
  localparam integer EVENT_CHANNELS_INDEX = CHANNELS * NUM_SLICES;
  localparam [7:0] EVENT_CHANNELS = EVENT_CHANNELS_INDEX[7:0];
  localparam [7:0] SLICE_CHANNELS = CHANNELS;
  localparam [CHANNELS-1:0] ALL_CHANNELS = {CHANNELS{1'b1}};

  localparam [2:0] O_IDLE = 3'd0;
  localparam [2:0] O_HEAD0 = 3'd1;
  localparam [2:0] O_HEAD1 = 3'd2;
  localparam [2:0] O_BODY = 3'd3;
  localparam [2:0] O_TRAIL = 3'd4;

  localparam [1:0] BUFFER_EMPTY = 2'd0;
  localparam [1:0] BUFFER_LOADING = 2'd1;
  localparam [1:0] BUFFER_FULL = 2'd2;

  // descriptor FIFO
  reg [DESC_DEPTH-1:0] desc_overflow_mem;
  reg [DESC_DEPTH-1:0] desc_data_lost_mem;
  reg [`EB_EVENT_W-1:0] desc_event_mem[0:DESC_DEPTH-1];
  reg [`EB_ECR_COUNT_W-1:0] desc_ecr_mem[0:DESC_DEPTH-1];
  reg [`EB_CROSSING_W-1:0] desc_crossing_mem[0:DESC_DEPTH-1];
  reg [`EB_INDEX_W-1:0] desc_central_mem[0:DESC_DEPTH-1];
  reg [`EB_SET_W-1:0] desc_set_mem[0:DESC_DEPTH-1];
  reg [DESC_DEPTH-1:0] desc_mode_mem;
  reg [DESC_DEPTH-1:0] desc_test_pulse_mem;
  reg [`EB_WINDOW_W-1:0] desc_window_mem[0:DESC_DEPTH-1];
  reg [`EB_WINDOW_W-1:0] desc_pre_mem[0:DESC_DEPTH-1];
  reg [`EB_RO_LATENCY_W-1:0] desc_latency_mem[0:DESC_DEPTH-1];
  reg [DESC_DEPTH-1:0] desc_zs_mem;
  reg [DESC_DEPTH-1:0] desc_compress_mem;
  reg [DESC_DEPTH-1:0] desc_accept_lost_mem;
  reg [`EB_RUN_COUNT_W-1:0] desc_count_mem[0:DESC_DEPTH-1];
  reg [DERAND_ADDR_W-1:0] desc_base_mem[0:DESC_DEPTH-1];

  reg [DESC_PTR_W-1:0] desc_rd_ptr_reg;
  reg [DESC_PTR_W-1:0] desc_wr_ptr_reg;
  reg [DESC_COUNT_W-1:0] desc_fill_reg;

  // event being sent
  reg [2:0] state_reg;
  reg cur_overflow_reg;
  reg cur_data_lost_reg;
  reg [`EB_EVENT_W-1:0] cur_event_reg;
  reg [`EB_ECR_COUNT_W-1:0] cur_ecr_reg;
  reg [`EB_CROSSING_W-1:0] cur_crossing_reg;
  reg [`EB_INDEX_W-1:0] cur_central_reg;
  reg [`EB_SET_W-1:0] cur_set_reg;
  reg cur_mode_reg;
  reg cur_test_pulse_reg;
  reg [`EB_WINDOW_W-1:0] cur_window_reg;
  reg [`EB_WINDOW_W-1:0] cur_pre_reg;
  reg [`EB_RO_LATENCY_W-1:0] cur_latency_reg;
  reg cur_zs_reg;
  reg cur_compress_reg;
  reg cur_accept_lost_reg;
  reg [`EB_RUN_COUNT_W-1:0] cur_remaining_reg;
  reg [15:0] beat_count_reg;

  // loader
  reg load_active_reg;
  reg [SLICE_W-1:0] load_slice_reg;
  reg [`EB_WINDOW_W-1:0] load_row_reg;
  reg [DERAND_ADDR_W-1:0] load_addr_reg;
  reg [DERAND_ADDR_W-1:0] load_group_base_reg;

  reg fetch_valid_reg;
  reg fetch_buffer_reg;
  reg [`EB_WINDOW_W-1:0] fetch_row_reg;
  reg fetch_last_reg;
  reg [COLUMN_W-1:0] fetch_column_reg;

  reg fill_valid_reg;
  reg fill_buffer_reg;
  reg [`EB_WINDOW_W-1:0] fill_row_reg;
  reg fill_last_reg;
  reg [BUFFER_ROW_W-1:0] fill_data_reg;

  // slice buffers
  reg [BUFFER_ROW_W-1:0] buffer_row_reg[0:2*ROWS-1];
  reg [1:0] buffer_state_reg[0:1];
  reg [CHANNELS-1:0] buffer_pass_reg[0:1];
  reg [CHANNELS-1:0] buffer_remaining_reg[0:1];

  // record stage
  reg rec_active_reg;
  reg [SLICE_W-1:0] rec_slice_reg;
  reg [7:0] rec_channel_base_reg;
  reg rec_valid_reg;
  reg [143:0] rec_data_reg;
  reg [3:0] rec_length_reg;
  reg [7:0] rec_count_reg;

  wire rec_ready;
  wire line_empty;
  wire pack_beat;
  wire beat_ready;

  // compressed records
  wire code_hold;
  wire code_valid;
  wire [`EB_COMP_CODE_W-1:0] code;
  wire [`EB_COMP_LENGTH_W-1:0] code_length;
  wire encoder_busy;
  wire code_empty;
  wire code_beat_valid;
  wire code_beat_ready;
  wire [`EB_AXIS_W-1:0] code_beat_data;
  wire code_room;

  // descriptor FIFO
  wire desc_pop = (state_reg == O_IDLE) && (desc_fill_reg != {DESC_COUNT_W{1'b0}});

  always @(posedge clk) begin
    if (desc_push) begin
      desc_overflow_mem[desc_wr_ptr_reg]    <= desc_overflow;
      desc_data_lost_mem[desc_wr_ptr_reg]   <= desc_data_lost;
      desc_event_mem[desc_wr_ptr_reg]       <= desc_event;
      desc_ecr_mem[desc_wr_ptr_reg]         <= desc_ecr;
      desc_crossing_mem[desc_wr_ptr_reg]    <= desc_crossing;
      desc_central_mem[desc_wr_ptr_reg]     <= desc_central;
      desc_set_mem[desc_wr_ptr_reg]         <= desc_set;
      desc_mode_mem[desc_wr_ptr_reg]        <= desc_mode;
      desc_test_pulse_mem[desc_wr_ptr_reg]  <= desc_test_pulse;
      desc_window_mem[desc_wr_ptr_reg]      <= desc_window;
      desc_pre_mem[desc_wr_ptr_reg]         <= desc_pre;
      desc_latency_mem[desc_wr_ptr_reg]     <= desc_latency;
      desc_zs_mem[desc_wr_ptr_reg]          <= desc_zs;
      desc_compress_mem[desc_wr_ptr_reg]    <= desc_compress;
      desc_accept_lost_mem[desc_wr_ptr_reg] <= desc_accept_lost;
      desc_count_mem[desc_wr_ptr_reg]       <= desc_count;
      desc_base_mem[desc_wr_ptr_reg]        <= desc_base;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_rd_ptr_reg <= {DESC_PTR_W{1'b0}};
      desc_wr_ptr_reg <= {DESC_PTR_W{1'b0}};
      desc_fill_reg   <= {DESC_COUNT_W{1'b0}};
    end else begin
      if (desc_push) begin
        desc_wr_ptr_reg <= (desc_wr_ptr_reg == DESC_LAST) ? {DESC_PTR_W{1'b0}} : desc_wr_ptr_reg + 1'b1;
      end
      if (desc_pop) begin
        desc_rd_ptr_reg <= (desc_rd_ptr_reg == DESC_LAST) ? {DESC_PTR_W{1'b0}} : desc_rd_ptr_reg + 1'b1;
      end
      if (desc_push && !desc_pop) begin
        desc_fill_reg <= desc_fill_reg + 1'b1;
      end else if (!desc_push && desc_pop) begin
        desc_fill_reg <= desc_fill_reg - 1'b1;
      end
    end
  end

  // event beats
  wire cur_empty = cur_overflow_reg || cur_data_lost_reg;
  reg [7:0] flags;

  always @(*) begin
    flags                         = 8'h00;
    flags[`EB_EVFLAG_OVERFLOW]    = cur_overflow_reg;
    flags[`EB_EVFLAG_DATA_LOST]   = cur_data_lost_reg;
    flags[`EB_EVFLAG_ACCEPT_LOST] = cur_accept_lost_reg;
    flags[`EB_EVFLAG_TEST_PULSE]  = cur_test_pulse_reg;
    flags[`EB_EVFLAG_ZS]          = cur_zs_reg && !cur_empty;
    flags[`EB_EVFLAG_EMPTY]       = cur_empty;
  end

  wire [`EB_AXIS_W-1:0] header0 = {
    `EB_EVENT_MARKER, `EB_EVENT_VERSION, cur_ecr_reg, cur_event_reg, 4'h0, cur_crossing_reg
  };
  wire [`EB_AXIS_W-1:0] header1 = {
    EVENT_CHANNELS,
    cur_window_reg,
    cur_pre_reg,
    cur_zs_reg,
    cur_compress_reg,
    1'b0,
    cur_latency_reg,
    flags,
    1'b0,
    cur_mode_reg,
    cur_set_reg,
    cur_central_reg,
    16'h0000
  };
  wire [7:0] trailer_records = cur_compress_reg ? rec_count_reg : 8'h00;
  wire [`EB_AXIS_W-1:0] trailer = {
    `EB_TRAILER_MARKER, flags, cur_event_reg, trailer_records, beat_count_reg + 16'd1
  };

  wire records_done = !rec_active_reg && !rec_valid_reg;
  // A compressed body is done once the encoder is idle and the code packer has
  // flushed its last partial beat.
  wire pack_empty = line_empty && !encoder_busy && code_empty;
  wire body_done = records_done && pack_empty;
  wire beat_valid = (state_reg == O_HEAD0) || (state_reg == O_HEAD1) || (state_reg == O_TRAIL);
  wire beat_sent = beat_valid && beat_ready;
  // The sequencer stays in the body state in the next cycle unless the body
  // is done, and then the packer is empty and offers no beat.
  wire code_beat_room = code_room && (state_reg == O_BODY) && !body_done;
  wire run_again = cur_overflow_reg && (cur_remaining_reg != {{(`EB_RUN_COUNT_W - 1) {1'b0}}, 1'b1});
  reg [`EB_AXIS_W-1:0] beat_data;

  always @(*) begin
    case (state_reg)
      O_HEAD0: beat_data = header0;
      O_HEAD1: beat_data = header1;
      default: beat_data = trailer;
    endcase
  end

  // sequencer
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= O_IDLE;
    end else begin
      case (state_reg)
        O_IDLE: begin
          if (desc_pop) begin
            state_reg <= O_HEAD0;
          end
        end
        O_HEAD0: begin
          if (beat_ready) begin
            state_reg <= O_HEAD1;
          end
        end
        O_HEAD1: begin
          if (beat_ready) begin
            state_reg <= cur_empty ? O_TRAIL : O_BODY;
          end
        end
        O_BODY: begin
          if (body_done) begin
            state_reg <= O_TRAIL;
          end
        end
        O_TRAIL: begin
          if (beat_ready) begin
            state_reg <= run_again ? O_HEAD0 : O_IDLE;
          end
        end
        default: state_reg <= O_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (desc_pop) begin
      cur_overflow_reg    <= desc_overflow_mem[desc_rd_ptr_reg];
      cur_data_lost_reg   <= desc_data_lost_mem[desc_rd_ptr_reg];
      cur_event_reg       <= desc_event_mem[desc_rd_ptr_reg];
      cur_ecr_reg         <= desc_ecr_mem[desc_rd_ptr_reg];
      cur_crossing_reg    <= desc_crossing_mem[desc_rd_ptr_reg];
      cur_central_reg     <= desc_central_mem[desc_rd_ptr_reg];
      cur_set_reg         <= desc_set_mem[desc_rd_ptr_reg];
      cur_mode_reg        <= desc_mode_mem[desc_rd_ptr_reg];
      cur_test_pulse_reg  <= desc_test_pulse_mem[desc_rd_ptr_reg];
      cur_window_reg      <= desc_window_mem[desc_rd_ptr_reg];
      cur_pre_reg         <= desc_pre_mem[desc_rd_ptr_reg];
      cur_latency_reg     <= desc_latency_mem[desc_rd_ptr_reg];
      cur_zs_reg          <= desc_zs_mem[desc_rd_ptr_reg];
      cur_compress_reg    <= desc_compress_mem[desc_rd_ptr_reg];
      cur_accept_lost_reg <= desc_accept_lost_mem[desc_rd_ptr_reg];
      cur_remaining_reg   <= desc_count_mem[desc_rd_ptr_reg];
    end else if ((state_reg == O_TRAIL) && beat_ready && run_again) begin
      cur_event_reg       <= cur_event_reg + 1'b1;
      cur_accept_lost_reg <= 1'b0;
      cur_remaining_reg   <= cur_remaining_reg - 1'b1;
    end
  end

  // beats of the event so far, header included
  always @(posedge clk) begin
    if ((state_reg == O_HEAD0) && beat_ready) begin
      beat_count_reg <= 16'd1;
    end else if (beat_sent || pack_beat) begin
      beat_count_reg <= beat_count_reg + 1'b1;
    end
  end

  // loader, one slice per buffer
  wire load_buffer = load_slice_reg[0];
  wire [COLUMN_W-1:0] load_column = load_slice_reg[COLUMN_W-1:0];
  wire load_first = (load_row_reg == {`EB_WINDOW_W{1'b0}});
  wire load_last_row = (load_row_reg == cur_window_reg);
  wire load_group_end = (load_column == LAST_COLUMN);
  wire                load_request = load_active_reg && (!load_first || (buffer_state_reg[load_buffer] == BUFFER_EMPTY));
  wire load_issue = load_request && rd_grant;

  always @(posedge clk) begin
    if (!rst_n) begin
      load_active_reg <= 1'b0;
    end else if (desc_pop) begin
      load_active_reg <= !(desc_overflow_mem[desc_rd_ptr_reg] || desc_data_lost_mem[desc_rd_ptr_reg]);
    end else if (load_issue && load_last_row && (load_slice_reg == LAST_SLICE)) begin
      load_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (desc_pop) begin
      load_slice_reg      <= {SLICE_W{1'b0}};
      load_row_reg        <= {`EB_WINDOW_W{1'b0}};
      load_addr_reg       <= desc_base_mem[desc_rd_ptr_reg];
      load_group_base_reg <= desc_base_mem[desc_rd_ptr_reg];
    end else if (load_issue) begin
      if (load_last_row) begin
        load_row_reg   <= {`EB_WINDOW_W{1'b0}};
        load_slice_reg <= load_slice_reg + 1'b1;
        if (load_group_end) begin
          load_addr_reg       <= load_addr_reg + 1'b1;
          load_group_base_reg <= load_addr_reg + 1'b1;
        end else begin
          load_addr_reg <= load_group_base_reg;
        end
      end else begin
        load_row_reg  <= load_row_reg + 1'b1;
        load_addr_reg <= load_addr_reg + 1'b1;
      end
    end
  end

  // read return, column select and slot 15 dropped
  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_valid_reg <= 1'b0;
      fill_valid_reg  <= 1'b0;
    end else begin
      fetch_valid_reg <= load_issue;
      fill_valid_reg  <= fetch_valid_reg;
    end
  end

  always @(posedge clk) begin
    fetch_buffer_reg <= load_buffer;
    fetch_row_reg    <= load_row_reg;
    fetch_last_reg   <= load_last_row;
    fetch_column_reg <= load_column;

    fill_buffer_reg  <= fetch_buffer_reg;
    fill_row_reg     <= fetch_row_reg;
    fill_last_reg    <= fetch_last_reg;
    if (fetch_valid_reg) begin
      fill_data_reg <= rd_data[fetch_column_reg*ROW_W+:BUFFER_ROW_W];
    end
  end

  // channel flags of the row being written
  reg     [CHANNELS-1:0] fill_above;
  reg     [CHANNELS-1:0] fill_id;
  integer                channel;

  always @(*) begin
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      fill_above[channel] = fill_data_reg[channel*SLOT_W+`EB_SAMPLE_ABOVE];
      fill_id[channel]    = fill_data_reg[channel*SLOT_W+`EB_RESULT_ID];
    end
  end

  wire fill_result = (fill_row_reg == cur_window_reg);
  wire [CHANNELS-1:0] fill_pass = fill_result ? (buffer_pass_reg[fill_buffer_reg] | fill_id) :
      (fill_row_reg == {`EB_WINDOW_W{1'b0}}) ? fill_above : (buffer_pass_reg[fill_buffer_reg] | fill_above);

  always @(posedge clk) begin
    if (fill_valid_reg) begin
      buffer_row_reg[{fill_buffer_reg, fill_row_reg}] <= fill_data_reg;
      buffer_pass_reg[fill_buffer_reg]                <= fill_pass;
    end
  end

  // record stage, lowest channel first
  wire rec_buffer = rec_slice_reg[0];
  wire [CHANNELS-1:0] rec_remaining = buffer_remaining_reg[rec_buffer];
  wire [CHANNELS-1:0] rec_pick = rec_remaining & (~rec_remaining + 1'b1);
  wire [CHANNELS-1:0] rec_left = rec_remaining & ~rec_pick;
  wire rec_advance = cur_compress_reg ? !code_hold : (!rec_valid_reg || rec_ready);
  wire rec_step = rec_active_reg && (buffer_state_reg[rec_buffer] == BUFFER_FULL) && rec_advance;
  wire rec_slice_done = rec_step && (rec_left == {CHANNELS{1'b0}});

  reg [3:0] rec_channel;
  reg [SLOT_W*ROWS-1:0] rec_column;
  integer row;

  always @(*) begin
    rec_channel = 4'd0;
    rec_column  = {(SLOT_W * ROWS) {1'b0}};
    for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
      if (rec_pick[channel]) begin
        rec_channel = channel[3:0];
      end
      for (row = 0; row < ROWS; row = row + 1) begin
        rec_column[(ROWS-1-row)*SLOT_W+:SLOT_W] = rec_column[(ROWS-1-row)*SLOT_W+:SLOT_W] |
            (buffer_row_reg[{rec_buffer, row[2:0]}][channel*SLOT_W+:SLOT_W] & {SLOT_W{rec_pick[channel]}});
      end
    end
  end

  wire [SLOT_W-1:0] rec_number = {8'h00, rec_channel_base_reg + {4'h0, rec_channel}};

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_active_reg <= 1'b0;
      rec_valid_reg  <= 1'b0;
    end else begin
      if (desc_pop) begin
        rec_active_reg <= !(desc_overflow_mem[desc_rd_ptr_reg] || desc_data_lost_mem[desc_rd_ptr_reg]);
      end else if (rec_slice_done && (rec_slice_reg == LAST_SLICE)) begin
        rec_active_reg <= 1'b0;
      end
      if (rec_advance) begin
        rec_valid_reg <= rec_step && (rec_remaining != {CHANNELS{1'b0}});
      end
    end
  end

  always @(posedge clk) begin
    if (desc_pop) begin
      rec_slice_reg        <= {SLICE_W{1'b0}};
      rec_channel_base_reg <= 8'd0;
    end else if (rec_slice_done) begin
      rec_slice_reg        <= rec_slice_reg + 1'b1;
      rec_channel_base_reg <= rec_channel_base_reg + SLICE_CHANNELS;
    end
    if (rec_step) begin
      rec_data_reg   <= cur_zs_reg ? {rec_number, rec_column} : {rec_column, {SLOT_W{1'b0}}};
      rec_length_reg <= {1'b0, cur_window_reg} + 4'd1 + {3'd0, cur_zs_reg};
    end
  end

  // records of the event, sent in the trailer of a compressed event
  always @(posedge clk) begin
    if (desc_pop) begin
      rec_count_reg <= 8'd0;
    end else if (rec_step && (rec_remaining != {CHANNELS{1'b0}})) begin
      rec_count_reg <= rec_count_reg + 1'b1;
    end
  end

  // buffer hand-over between loader and record stage
  integer buffer;

  always @(posedge clk) begin
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
      if (!rst_n) begin
        buffer_state_reg[buffer] <= BUFFER_EMPTY;
      end else if (load_issue && load_first && (load_buffer == buffer[0])) begin
        buffer_state_reg[buffer] <= BUFFER_LOADING;
      end else if (fill_valid_reg && fill_last_reg && (fill_buffer_reg == buffer[0])) begin
        buffer_state_reg[buffer] <= BUFFER_FULL;
      end else if (rec_slice_done && (rec_buffer == buffer[0])) begin
        buffer_state_reg[buffer] <= BUFFER_EMPTY;
      end
    end
  end

  always @(posedge clk) begin
    for (buffer = 0; buffer < 2; buffer = buffer + 1) begin
      if (fill_valid_reg && fill_last_reg && (fill_buffer_reg == buffer[0])) begin
        buffer_remaining_reg[buffer] <= cur_zs_reg ? fill_pass : ALL_CHANNELS;
      end else if (rec_step && (rec_buffer == buffer[0])) begin
        buffer_remaining_reg[buffer] <= rec_left;
      end
    end
  end

  // The record stage and every encoder stage move together on the packer's
  // registered hold, so no enable depends on m_axis_tready in the same cycle.
  eb_comp_encoder u_encoder (
      .clk       (clk),
      .rst_n     (rst_n),
      .advance   (!code_hold),
      .in_valid  (rec_valid_reg && cur_compress_reg),
      .in_channel(rec_data_reg[128+:`EB_COMP_CHANNEL_W]),
      .in_window (cur_window_reg),
      .in_zs     (cur_zs_reg),
      .in_words  (cur_zs_reg ? rec_data_reg[127:0] : rec_data_reg[143:16]),
      .out_valid (code_valid),
      .out_code  (code),
      .out_length(code_length),
      .out_busy  (encoder_busy)
  );

  eb_comp_pack u_code_pack (
      .clk        (clk),
      .rst_n      (rst_n),
      .code_valid (code_valid),
      .code       (code),
      .code_length(code_length),
      .hold       (code_hold),
      .flush      ((state_reg == O_BODY) && records_done && !encoder_busy),
      .beat_valid (code_beat_valid),
      .beat_data  (code_beat_data),
      .beat_ready (code_beat_ready),
      .beat_room  (code_beat_room),
      .empty      (code_empty)
  );

  // packing and stream
  eb_event_pack u_pack (
      .clk          (clk),
      .rst_n        (rst_n),
      .rec_valid    (rec_valid_reg && !cur_compress_reg),
      .rec_ready    (rec_ready),
      .rec_data     (rec_data_reg),
      .rec_length   (rec_length_reg),
      .flush        ((state_reg == O_BODY) && records_done),
      .beat_valid   (beat_valid),
      .beat_ready   (beat_ready),
      .beat_data    (beat_data),
      .beat_last    (state_reg == O_TRAIL),
      .code_valid   (code_beat_valid),
      .code_ready   (code_beat_ready),
      .code_data    (code_beat_data),
      .code_room    (code_room),
      .pack_empty   (line_empty),
      .pack_beat    (pack_beat),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .m_axis_tlast (m_axis_tlast)
  );

  // status pulses at the trailer transfer
  reg event_sent_reg;
  reg data_lost_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      event_sent_reg <= 1'b0;
      data_lost_reg  <= 1'b0;
    end else begin
      event_sent_reg <= m_axis_tvalid && m_axis_tready && m_axis_tlast;
      data_lost_reg  <= m_axis_tvalid && m_axis_tready && m_axis_tlast && m_axis_tdata[48+`EB_EVFLAG_DATA_LOST];
    end
  end

  assign desc_space    = (desc_fill_reg != DESC_FULL);
  assign rd_req        = load_request;
  assign rd_addr       = load_addr_reg;
  assign release_valid = load_issue && load_last_row && load_group_end;
  assign release_words = {1'b0, cur_window_reg} + 4'd1;
  assign event_sent    = event_sent_reg;
  assign data_lost     = data_lost_reg;

endmodule
