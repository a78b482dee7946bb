// Timing reference of the block. The phase, crossing, index and orbit counters
// run freely from reset, the first BCR aligns them and later BCRs are only
// checked, realigning the crossing at a phase-14 boundary. A commit request
// takes effect at the next crossing 0 and opens a hold-off of 128 cycles.
// The unit also owns the bunch-pattern RAM, the test-pulse sequencer and the
// accept numbering, and builds the timing tag of the current cycle, with the
// train position of every crossing turned into its coefficient set.
`include "eb_defs.vh"

module eb_timing (
    input  wire                         clk,
    input  wire                         rst_n,
    // strobes and commands
    input  wire                         bcr_strobe,
    input  wire                         ecr_strobe,
    input  wire                         l1a_strobe,
    input  wire                         tp_request,
    input  wire                         tp_command,
    input  wire                         commit_request,
    // shadow settings
    input  wire [   `EB_CROSSING_W-1:0] orbit_length,
    input  wire [   `EB_CROSSING_W-1:0] tp_crossing,
    input  wire [                  7:0] tp_delay,
    input  wire [                 15:0] tp_count,
    input  wire [                 15:0] tp_spacing,
    input  wire [     `EB_WINDOW_W-1:0] ro_window,
    input  wire [     `EB_WINDOW_W-1:0] ro_pre,
    input  wire [ `EB_RO_LATENCY_W-1:0] ro_latency,
    input  wire                         ro_zs,
    input  wire                         ro_compress,
    input  wire [     `EB_LIMITS_W-1:0] set_limits,
    input  wire                         input_mode,
    // bunch-pattern request port
    input  wire                         bp_req_valid,
    output wire                         bp_req_ready,
    input  wire                         bp_req_write,
    input  wire [                  6:0] bp_req_addr,
    input  wire [                 31:0] bp_req_wdata,
    input  wire [                  3:0] bp_req_wstrb,
    output wire                         bp_rsp_valid,
    output wire [                 31:0] bp_rsp_rdata,
    // tag and test pulse
    output wire [        `EB_TAG_W-1:0] tag_out,
    output wire [      `EB_PHASE_W-1:0] phase_next,
    output wire                         tp_fire,
    // accept port
    output wire                         acc_valid,
    output wire [      `EB_EVENT_W-1:0] acc_event,
    output wire [  `EB_ECR_COUNT_W-1:0] acc_ecr,
    output wire [   `EB_CROSSING_W-1:0] acc_crossing,
    output wire [      `EB_INDEX_W-1:0] acc_index,
    output wire                         acc_test_pulse,
    output wire [     `EB_WINDOW_W-1:0] acc_window,
    output wire [     `EB_WINDOW_W-1:0] acc_pre,
    output wire [ `EB_RO_LATENCY_W-1:0] acc_latency,
    output wire                         acc_zs,
    output wire                         acc_compress,
    // status
    output wire [   `EB_CROSSING_W-1:0] orbit_length_active,
    // the simulator renames this C++ keyword internally, the port keeps it
    /* verilator lint_off SYMRSVDWORD */
    output wire                         synchronized,
    /* verilator lint_on SYMRSVDWORD */
    output wire                         commit_pending,
    output wire                         commit_holdoff,
    output wire                         write_hold,
    output wire                         pattern_busy,
    output wire                         phase_error,
    output wire                         crossing_error,
    output wire [`EB_ORBIT_COUNT_W-1:0] orbit_count,
    output wire [      `EB_EVENT_W-1:0] event_number,
    output wire [  `EB_ECR_COUNT_W-1:0] ecr_count
);

  localparam [`EB_PHASE_W-1:0] LAST_PHASE = `EB_PHASES - 1;
  localparam [6:0] HOLDOFF_LAST = 7'd127;
  // pattern requests stop this many phases before a natural orbit boundary,
  // so that a software write has finished when the commit is decided
  localparam [`EB_PHASE_W-1:0] BLOCK_PHASE = 4'd8;

  reg [`EB_PHASE_W-1:0] phase_reg;
  reg [`EB_CROSSING_W-1:0] crossing_reg;
  reg [`EB_INDEX_W-1:0] index_reg;
  reg [`EB_ORBIT_COUNT_W-1:0] orbit_count_reg;
  reg sync_reg;
  reg orbit_start_reg;
  reg restart_reg;
  reg phase_error_reg;
  reg crossing_error_reg;

  reg pending_reg;
  reg commit_reg;
  reg holdoff_reg;
  reg [6:0] holdoff_count_reg;

  reg [`EB_CROSSING_W-1:0] orbit_last_reg;
  reg [`EB_WINDOW_W-1:0] window_active_reg;
  reg [`EB_WINDOW_W-1:0] pre_active_reg;
  reg [`EB_RO_LATENCY_W-1:0] latency_active_reg;
  reg zs_active_reg;
  reg compress_active_reg;

  wire empty;
  wire pattern_busy_int;
  wire write_busy;
  wire tp_flag;
  wire internal_accept;

  // next crossing
  wire phase_last = (phase_reg == LAST_PHASE);
  wire crossing_last = (crossing_reg >= orbit_last_reg);
  wire first_bcr = bcr_strobe && !sync_reg;
  wire later_bcr = bcr_strobe && sync_reg;
  wire crossing_start = first_bcr || phase_last;
  wire to_zero = first_bcr || (phase_last && (later_bcr || crossing_last));
  wire [`EB_CROSSING_W-1:0] next_crossing = to_zero ? {`EB_CROSSING_W{1'b0}} : crossing_reg + 1'b1;
  wire [`EB_PHASE_W-1:0] next_phase = crossing_start ? {`EB_PHASE_W{1'b0}} : phase_reg + 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`EB_PHASE_W{1'b0}};
      crossing_reg <= {`EB_CROSSING_W{1'b0}};
      index_reg <= {`EB_INDEX_W{1'b0}};
      orbit_count_reg <= {`EB_ORBIT_COUNT_W{1'b0}};
      sync_reg <= 1'b0;
      orbit_start_reg <= 1'b1;
      phase_error_reg <= 1'b0;
      crossing_error_reg <= 1'b0;
    end else begin
      phase_reg <= next_phase;
      if (crossing_start) begin
        crossing_reg <= next_crossing;
        index_reg <= index_reg + 1'b1;
        orbit_start_reg <= to_zero;
      end
      if (to_zero) begin
        orbit_count_reg <= orbit_count_reg + 1'b1;
      end
      if (first_bcr) begin
        sync_reg <= 1'b1;
      end
      phase_error_reg <= later_bcr && !phase_last;
      crossing_error_reg <= later_bcr && phase_last && !crossing_last;
    end
  end

  // commit
  wire commit_wanted = pending_reg || commit_request;
  wire commit_now = to_zero && commit_wanted && !pattern_busy_int && !write_busy && !holdoff_reg;
  wire load_globals = commit_reg && (phase_reg == {`EB_PHASE_W{1'b0}});

  // crossing numbers restart: a BCR that moves the count, or a new orbit length
  wire [`EB_CROSSING_W-1:0] orbit_last_shadow;
  wire realign = (first_bcr || (later_bcr && phase_last)) && !(phase_last && crossing_last);
  wire length_change = commit_now && (orbit_last_shadow != orbit_last_reg);

  // Every completed write handshake on the pattern port, whatever its data,
  // makes the next commit a pattern commit. write_busy already keeps a
  // commit out of the cycle of a handshake.
  reg pattern_written_reg;
  wire pattern_write = bp_req_valid && bp_req_ready && bp_req_write;
  wire pattern_commit = commit_now && pattern_written_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pattern_written_reg <= 1'b0;
    end else if (commit_now) begin
      pattern_written_reg <= pattern_write;
    end else if (pattern_write) begin
      pattern_written_reg <= 1'b1;
    end
  end

  // Set map. The active copy loads at the commit itself, so the limits that
  // pick the set of the commit crossing are exactly those in force after it.
  reg [`EB_LIMITS_W-1:0] limits_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      limits_active_reg <= {`EB_LIMITS_W{1'b0}};
    end else if (commit_now) begin
      limits_active_reg <= set_limits;
    end
  end

  wire [`EB_LIMITS_W-1:0] limits_next = commit_now ? set_limits : limits_active_reg;
  wire limits_change = commit_now && (set_limits != limits_active_reg);
  wire sets_on_next = (limits_next != {`EB_LIMITS_W{1'b0}});

  // Input mode, fixed for a crossing at its start like the set
  reg mode_active_reg;
  reg oversampled_reg;

  wire mode_next = commit_now ? input_mode : mode_active_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mode_active_reg <= 1'b0;
      oversampled_reg <= 1'b0;
    end else begin
      if (commit_now) begin
        mode_active_reg <= input_mode;
      end
      if (crossing_start) begin
        oversampled_reg <= mode_next;
      end
    end
  end

  function [`EB_SET_W-1:0] set_of;
    input [`EB_POSITION_W-1:0] position;
    input [`EB_LIMITS_W-1:0] limits;
    begin
      if (position == {`EB_POSITION_W{1'b0}}) begin
        set_of = 2'd0;
      end else if (position <= limits[`EB_LIMIT1]) begin
        set_of = 2'd1;
      end else if (position <= limits[`EB_LIMIT2]) begin
        set_of = 2'd2;
      end else if (position <= limits[`EB_LIMIT3]) begin
        set_of = 2'd3;
      end else begin
        set_of = 2'd0;
      end
    end
  endfunction

  // Train position. The registers hold the position and set that the current
  // crossing has if it is filled. The empty bit of the ending crossing may
  // come straight from the RAM output, so both candidates are ready before
  // it and it only selects.
  localparam [`EB_POSITION_W-1:0] FIRST_POSITION = 8'd1;

  reg [`EB_POSITION_W-1:0] fill_position_reg;
  reg [`EB_SET_W-1:0] fill_set_reg;
  reg settled_reg;
  reg sets_on_reg;

  wire position_full = (fill_position_reg == `EB_POSITION_MAX);
  wire [`EB_POSITION_W-1:0] train_position = position_full ?
      `EB_POSITION_MAX : fill_position_reg + 1'b1;

  wire [`EB_SET_W-1:0] train_set_shadow = set_of(train_position, set_limits);
  wire [`EB_SET_W-1:0] train_set_active = set_of(train_position, limits_active_reg);
  wire [`EB_SET_W-1:0] first_set_shadow = set_of(FIRST_POSITION, set_limits);
  wire [`EB_SET_W-1:0] first_set_active = set_of(FIRST_POSITION, limits_active_reg);
  wire [`EB_SET_W-1:0] train_set = commit_now ? train_set_shadow : train_set_active;
  wire [`EB_SET_W-1:0] first_set = commit_now ? first_set_shadow : first_set_active;

  // positions settle on a crossing of position 0 or 255 after the last disruption
  wire disruption = realign || length_change || pattern_commit;
  wire ending_settles = empty || position_full;

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_position_reg <= FIRST_POSITION;
      fill_set_reg <= 2'd0;
      settled_reg <= 1'b0;
      sets_on_reg <= 1'b0;
      restart_reg <= 1'b0;
    end else if (crossing_start) begin
      fill_position_reg <= empty ? FIRST_POSITION : train_position;
      fill_set_reg <= empty ? first_set : train_set;
      settled_reg <= !disruption && (settled_reg || ending_settles);
      sets_on_reg <= sets_on_next;
      restart_reg <= to_zero && (realign || length_change || limits_change ||
          (pattern_commit && sets_on_next));
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      pending_reg <= 1'b0;
      commit_reg <= 1'b0;
      holdoff_reg <= 1'b0;
      holdoff_count_reg <= 7'd0;
    end else begin
      pending_reg <= commit_wanted && !commit_now;
      if (crossing_start) begin
        commit_reg <= commit_now;
      end
      if (commit_now) begin
        holdoff_reg <= 1'b1;
        holdoff_count_reg <= 7'd0;
      end else if (holdoff_reg) begin
        holdoff_count_reg <= holdoff_count_reg + 1'b1;
        if (holdoff_count_reg == HOLDOFF_LAST) begin
          holdoff_reg <= 1'b0;
        end
      end
    end
  end

  // readout settings after the clamping rules
  wire [`EB_WINDOW_W-1:0] window_shadow = (ro_window == {`EB_WINDOW_W{1'b0}}) ? 3'd1 : ro_window;
  wire [`EB_WINDOW_W-1:0] pre_limit = window_shadow - 1'b1;
  wire [`EB_WINDOW_W-1:0] pre_shadow = (ro_pre > pre_limit) ? pre_limit : ro_pre;
  wire [`EB_RO_LATENCY_W-1:0] latency_shadow = (ro_latency < `EB_RO_LATENCY_MIN) ?
      `EB_RO_LATENCY_MIN : ((ro_latency > `EB_RO_LATENCY_MAX) ? `EB_RO_LATENCY_MAX : ro_latency);
  assign orbit_last_shadow = (orbit_length < `EB_ORBIT_LENGTH_MIN) ?
      `EB_ORBIT_LENGTH_MIN : orbit_length;

  // Active copies load at the end of phase 0 of the commit crossing. An accept
  // in that very cycle already takes the shadow values.
  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_last_reg <= `EB_ORBIT_LENGTH_DEFAULT;
      window_active_reg <= `EB_WINDOW_DEFAULT;
      pre_active_reg <= `EB_PRE_DEFAULT;
      latency_active_reg <= `EB_RO_LATENCY_DEFAULT;
      zs_active_reg <= 1'b0;
      compress_active_reg <= 1'b0;
    end else if (load_globals) begin
      orbit_last_reg <= orbit_last_shadow;
      window_active_reg <= window_shadow;
      pre_active_reg <= pre_shadow;
      latency_active_reg <= latency_shadow;
      zs_active_reg <= ro_zs;
      compress_active_reg <= ro_compress;
    end
  end

  wire [`EB_WINDOW_W-1:0] window_now = load_globals ? window_shadow : window_active_reg;
  wire [`EB_WINDOW_W-1:0] pre_now = load_globals ? pre_shadow : pre_active_reg;
  wire [`EB_RO_LATENCY_W-1:0] latency_now = load_globals ? latency_shadow : latency_active_reg;
  wire zs_now = load_globals ? ro_zs : zs_active_reg;
  wire compress_now = load_globals ? ro_compress : compress_active_reg;

  // Bunch pattern. Its ready and response valid need no gate, because the
  // register block on the other side is reset in the same cycle.
  wire request_block = holdoff_reg || (crossing_last && (phase_reg >= BLOCK_PHASE));

  eb_pattern u_pattern (
      .clk           (clk),
      .rst_n         (rst_n),
      .crossing_start(crossing_start),
      .to_zero       (to_zero),
      .next_crossing (next_crossing),
      .commit_swap   (commit_now),
      .request_block (request_block),
      .bp_req_valid  (bp_req_valid),
      .bp_req_ready  (bp_req_ready),
      .bp_req_write  (bp_req_write),
      .bp_req_addr   (bp_req_addr),
      .bp_req_wdata  (bp_req_wdata),
      .bp_req_wstrb  (bp_req_wstrb),
      .bp_rsp_valid  (bp_rsp_valid),
      .bp_rsp_rdata  (bp_rsp_rdata),
      .empty         (empty),
      .pattern_busy  (pattern_busy_int),
      .write_busy    (write_busy)
  );

  // test pulses
  eb_timing_tp u_tp (
      .clk            (clk),
      .rst_n          (rst_n),
      .request        (tp_request || tp_command),
      .crossing_start (crossing_start),
      .to_zero        (to_zero),
      .crossing       (crossing_reg),
      .commit         (commit_now),
      .tp_crossing    (tp_crossing),
      .tp_delay       (tp_delay),
      .tp_count       (tp_count),
      .tp_spacing     (tp_spacing),
      .tp_fire        (tp_fire),
      .tp_flag        (tp_flag),
      .internal_accept(internal_accept)
  );

  // accepts
  eb_timing_accept u_accept (
      .clk            (clk),
      .rst_n          (rst_n),
      .external_accept(l1a_strobe),
      .internal_accept(internal_accept),
      .ecr            (ecr_strobe),
      .crossing       (crossing_reg),
      .index          (index_reg),
      .window         (window_now),
      .pre            (pre_now),
      .latency        (latency_now),
      .zs             (zs_now),
      .compress       (compress_now),
      .acc_valid      (acc_valid),
      .acc_event      (acc_event),
      .acc_ecr        (acc_ecr),
      .acc_crossing   (acc_crossing),
      .acc_index      (acc_index),
      .acc_test_pulse (acc_test_pulse),
      .acc_window     (acc_window),
      .acc_pre        (acc_pre),
      .acc_latency    (acc_latency),
      .acc_zs         (acc_zs),
      .acc_compress   (acc_compress),
      .event_number   (event_number),
      .ecr_count      (ecr_count)
  );

  // The valid bit is the unit's own reset, because the first cycle after
  // reset already carries a valid tag while every register still shows reset.
  assign tag_out[`EB_TAG_PHASE] = phase_reg;
  assign tag_out[`EB_TAG_CROSSING] = crossing_reg;
  assign tag_out[`EB_TAG_INDEX] = index_reg;
  assign tag_out[`EB_TAG_EMPTY] = empty;
  assign tag_out[`EB_TAG_ORBIT_START] = orbit_start_reg;
  assign tag_out[`EB_TAG_COMMIT] = commit_reg;
  assign tag_out[`EB_TAG_TEST_PULSE] = tp_flag;
  assign tag_out[`EB_TAG_SYNC] = sync_reg;
  assign tag_out[`EB_TAG_VALID] = rst_n;
  assign tag_out[`EB_TAG_RESTART] = restart_reg;
  assign tag_out[`EB_TAG_SET] = empty ? 2'd0 : fill_set_reg;
  assign tag_out[`EB_TAG_SETTLED] = settled_reg;
  assign tag_out[`EB_TAG_SETS_ON] = sets_on_reg;
  assign tag_out[`EB_TAG_OVERSAMPLED] = oversampled_reg;

  // The framing loads its output words a cycle ahead, paced by this phase.
  assign phase_next = next_phase;

  assign orbit_length_active = orbit_last_reg;
  assign synchronized = sync_reg;
  assign commit_pending = pending_reg;
  assign commit_holdoff = holdoff_reg;

  // A shadow or COMMIT write acts one edge after its handshake, so one taken in
  // phase 14 would miss a commit decided in that cycle. Such writes therefore
  // wait in every phase 14, and, with a commit pending before the first BCR,
  // which may come in any phase, in every cycle.
  assign write_hold = holdoff_reg || phase_last || (commit_wanted && !sync_reg);
  assign pattern_busy = pattern_busy_int;
  assign phase_error = phase_error_reg;
  assign crossing_error = crossing_error_reg;
  assign orbit_count = orbit_count_reg;

endmodule
