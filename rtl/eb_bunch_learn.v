// Learning engine of the bunch-position correction, one per chip. It follows
// the filter sums of one channel at a time, keeps a running sum per crossing
// number in the accumulator, and in the orbit after a gate sends the rounded
// means to the slices as install writes. At every orbit boundary it decides,
// from its snapshot of the learning registers, the tag and the slices'
// reports, whether the gates go on, install or are discarded, and which
// channel comes next. While the coefficient sets are on and the train
// positions have not settled, no gate starts.
`include "eb_defs.vh"

module eb_bunch_learn #(
    parameter NUM_SLICES = 16
) (
    input  wire                                         clk,
    input  wire                                         rst_n,
    // only the phase, crossing, orbit-start, restart, valid and set-state
    // fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                        `EB_TAG_W-1:0] tag_41,
    input  wire [                        `EB_TAG_W-1:0] tag_62,
    /* verilator lint_on UNUSEDSIGNAL */
    // live learning registers
    input  wire                                         learn_enable,
    input  wire [                    `EB_LEARN_K_W-1:0] learn_k,
    input  wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE-1:0] learn_mask,
    input  wire                                         clear_counters,
    // from the slices, ORed
    input  wire                                         learn_strobe,
    input  wire [                       `EB_CORR_W-1:0] learn_s,
    input  wire                                         learn_taint,
    input  wire                                         gate_changed,
    input  wire                                         install_changed,
    // to the slices
    output wire                                         learn_valid,
    output wire [                                  3:0] learn_slice,
    output wire [                                  3:0] learn_channel,
    output wire                                         install_start,
    output wire [                                  3:0] install_slice,
    output wire [                                  3:0] install_channel,
    output wire                                         install_write,
    output wire [                   `EB_CROSSING_W-1:0] install_crossing,
    output wire [                       `EB_CORR_W-1:0] install_value,
    // status
    output wire                                         learn_collecting,
    output wire                                         learn_installing,
    output wire [                  `EB_CHANNEL_G_W-1:0] learn_status_channel,
    output wire [                                 11:0] learn_status_orbit,
    output wire                                         learn_settled,
    output wire [                                 31:0] install_count,
    output wire [                                 31:0] discard_count,
    output wire                                         learn_discard
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam MASK_W = NUM_SLICES * CHANNELS;
  localparam PHASE_W = `EB_PHASE_W;
  localparam CROSSING_W = `EB_CROSSING_W;
  localparam CORR_W = `EB_CORR_W;
  localparam ACC_W = `EB_ACC_W;
  localparam WORD_W = `EB_BUNCH_WORD_W;
  localparam K_W = `EB_LEARN_K_W;
  localparam G_W = `EB_CHANNEL_G_W;
  localparam ORBIT_W = 12;

  localparam [PHASE_W-1:0] LAST_PHASE = `EB_PHASES - 1;
  localparam [3:0] LAST_CHANNEL = CHANNELS - 1;
  localparam LAST_SLICE_INDEX = NUM_SLICES - 1;
  localparam [3:0] LAST_SLICE = LAST_SLICE_INDEX[3:0];

  // Offsets of the boundary steps, in cycles after T0(B). The snapshot is
  // copied one crossing before the decision, so that a boundary one crossing
  // later can take its own snapshot while this one is still being decided.
  localparam OFF_SNAPSHOT = `EB_OFF_LEARN_SNAPSHOT;
  localparam OFF_DECIDE = `EB_OFF_LEARN;
  localparam OFF_COPY = OFF_DECIDE - `EB_PHASES;
  localparam OFF_PRESENT = `EB_OFF_FIR_OUT;
  localparam OFF_SPECULATE = OFF_PRESENT - 1;
  localparam MARKERS = OFF_SPECULATE - OFF_SNAPSHOT;
  localparam MARK_COPY = OFF_COPY - OFF_SNAPSHOT - 1;
  localparam MARK_SPECULATE = OFF_SPECULATE - OFF_SNAPSHOT - 1;

  // A channel below this has sent the last sample of its orbit into the
  // taint flag by the speculation step.
  localparam SEEN_CHANNEL_COUNT = OFF_SPECULATE - OFF_COPY;
  localparam [3:0] SEEN_CHANNELS = SEEN_CHANNEL_COUNT[3:0];

  // install_start leaves at offset 70, after the last install write of the
  // previous install orbit (offset 65) and before the first of its own (80)
  localparam [PHASE_W-1:0] START_PHASE = 4'd7;

  // input registers
  reg strobe_reg;
  reg [CORR_W-1:0] sample_reg;
  reg taint_reg;
  reg gate_changed_reg;
  reg install_changed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      strobe_reg <= 1'b0;
      taint_reg <= 1'b0;
      gate_changed_reg <= 1'b0;
      install_changed_reg <= 1'b0;
    end else begin
      strobe_reg <= learn_strobe;
      taint_reg <= learn_taint;
      gate_changed_reg <= gate_changed;
      install_changed_reg <= install_changed;
    end
  end

  always @(posedge clk) begin
    sample_reg <= learn_s;
  end

  // tag decode
  wire [PHASE_W-1:0] phase = tag_62[`EB_TAG_PHASE];
  wire [CROSSING_W-1:0] crossing = tag_62[`EB_TAG_CROSSING];
  wire tag_valid = tag_62[`EB_TAG_VALID];
  wire renumber = tag_62[`EB_TAG_RESTART];
  wire settled = tag_62[`EB_TAG_SETTLED];
  wire start_held = tag_62[`EB_TAG_SETS_ON] && !settled;
  wire boundary = tag_valid && tag_62[`EB_TAG_ORBIT_START] && (phase == {PHASE_W{1'b0}});
  wire rmw_now = tag_valid && (phase == LAST_PHASE);
  wire start_now = tag_valid && (phase == START_PHASE);
  wire snapshot_now = tag_41[`EB_TAG_VALID] && tag_41[`EB_TAG_ORBIT_START] &&
      (tag_41[`EB_TAG_PHASE] == {PHASE_W{1'b0}});

  // boundary steps between snapshot and decision
  reg [MARKERS-1:0] marker_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      marker_reg <= {MARKERS{1'b0}};
    end else begin
      marker_reg <= {marker_reg[MARKERS-2:0], snapshot_now};
    end
  end

  wire copy_now = marker_reg[MARK_COPY];
  wire speculate_now = marker_reg[MARK_SPECULATE];
  wire boundary_in_flight = snapshot_now || (|marker_reg);

  // snapshot and its copy for the decision
  wire [K_W-1:0] k_limited = (learn_k > `EB_LEARN_K_MAX) ? `EB_LEARN_K_MAX : learn_k;

  reg snap_enable_reg;
  reg [K_W-1:0] snap_k_reg;
  reg [MASK_W-1:0] snap_mask_reg;
  reg snap_renumber_reg;
  reg dec_enable_reg;
  reg [K_W-1:0] dec_k_reg;
  reg [MASK_W-1:0] dec_mask_reg;
  reg dec_renumber_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      snap_enable_reg <= 1'b0;
      snap_k_reg <= {K_W{1'b0}};
      snap_mask_reg <= {MASK_W{1'b0}};
      snap_renumber_reg <= 1'b0;
      dec_enable_reg <= 1'b0;
      dec_k_reg <= {K_W{1'b0}};
      dec_mask_reg <= {MASK_W{1'b0}};
      dec_renumber_reg <= 1'b0;
    end else begin
      if (snapshot_now) begin
        snap_enable_reg <= learn_enable;
        snap_k_reg <= k_limited;
        snap_mask_reg <= learn_mask;
        snap_renumber_reg <= tag_41[`EB_TAG_RESTART];
      end
      if (copy_now) begin
        dec_enable_reg <= snap_enable_reg;
        dec_k_reg <= snap_k_reg;
        dec_mask_reg <= snap_mask_reg;
        dec_renumber_reg <= snap_renumber_reg;
      end
    end
  end

  // gate state
  reg col_valid_reg;
  reg [3:0] col_slice_reg;
  reg [3:0] col_channel_reg;
  reg [G_W-1:0] col_g_reg;
  reg [ORBIT_W-1:0] col_orbit_reg;
  reg [K_W-1:0] col_k_reg;
  reg col_taint_reg;
  reg [3:0] start_slice_reg;
  reg [3:0] start_channel_reg;

  // next channel, step 1: per slice, the first mask bit at or after the
  // start and the first mask bit at all
  reg [NUM_SLICES-1:0] after_any_reg;
  reg [NUM_SLICES*4-1:0] after_first_reg;
  reg [NUM_SLICES-1:0] mask_any_reg;
  reg [NUM_SLICES*4-1:0] mask_first_reg;
  reg [NUM_SLICES-1:0] slice_bit_reg;
  wire [NUM_SLICES-1:0] slice_hit;

  function [3:0] first_set;
    input [CHANNELS-1:0] bits;
    integer c;
    begin
      first_set = 4'd0;
      for (c = CHANNELS - 1; c >= 0; c = c - 1) begin
        if (bits[c]) first_set = c[3:0];
      end
    end
  endfunction

  wire [CHANNELS-1:0] channel_after;

  genvar chan, slice;
  generate
    for (chan = 0; chan < CHANNELS; chan = chan + 1) begin : gen_channel
      localparam [3:0] CHANNEL_ID = chan;
      assign channel_after[chan] = (CHANNEL_ID >= start_channel_reg);
    end

    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : gen_slice
      localparam [3:0] SLICE_ID = slice;
      wire [CHANNELS-1:0] slice_mask = dec_mask_reg[slice*CHANNELS+:CHANNELS];
      wire [15:0] slice_mask_wide = {1'b0, slice_mask};
      wire slice_later;
      wire [CHANNELS-1:0] slice_after = slice_later ? slice_mask :
          ((SLICE_ID == start_slice_reg) ? (slice_mask & channel_after) : {CHANNELS{1'b0}});

      if (slice == 0) begin : gen_first
        assign slice_later = 1'b0;
      end else begin : gen_later
        assign slice_later = (SLICE_ID > start_slice_reg);
      end

      always @(posedge clk) begin
        after_any_reg[slice] <= |slice_after;
        after_first_reg[slice*4+:4] <= first_set(slice_after);
        mask_any_reg[slice] <= |slice_mask;
        mask_first_reg[slice*4+:4] <= first_set(slice_mask);
        slice_bit_reg[slice] <= slice_mask_wide[col_channel_reg];
      end

      assign slice_hit[slice] = slice_bit_reg[slice] && (SLICE_ID == col_slice_reg);
    end
  endgenerate

  // step 2: the first slice with a bit after the start, else the first slice
  // with any bit, which wraps the search
  reg [3:0] after_slice;
  reg [3:0] any_slice;
  integer s;

  always @(*) begin
    after_slice = 4'd0;
    any_slice   = 4'd0;
    for (s = NUM_SLICES - 1; s >= 0; s = s - 1) begin
      if (after_any_reg[s]) after_slice = s[3:0];
      if (mask_any_reg[s]) any_slice = s[3:0];
    end
  end

  wire use_after = |after_any_reg;
  wire [3:0] pick_slice = use_after ? after_slice : any_slice;
  wire [3:0] pick_channel = use_after ? after_first_reg[after_slice*4+:4] :
      mask_first_reg[any_slice*4+:4];

  reg pick_valid_reg;
  reg [3:0] pick_slice_reg;
  reg [3:0] pick_channel_reg;

  always @(posedge clk) begin
    pick_valid_reg   <= |mask_any_reg;
    pick_slice_reg   <= pick_slice;
    pick_channel_reg <= pick_channel;
  end

  // step 3: global channel number
  reg next_valid_reg;
  reg [3:0] next_slice_reg;
  reg [3:0] next_channel_reg;
  reg [G_W-1:0] next_g_reg;

  always @(posedge clk) begin
    next_valid_reg <= pick_valid_reg;
    next_slice_reg <= pick_slice_reg;
    next_channel_reg <= pick_channel_reg;
    next_g_reg <= {pick_slice_reg, 4'd0} - {4'd0, pick_slice_reg} + {4'd0, pick_channel_reg};
  end

  // mask bit of the collecting channel, per slice above and then selected
  reg gate_mask_reg;

  always @(posedge clk) begin
    gate_mask_reg <= |slice_hit;
  end

  // setup reports of the slices, held until the decision
  reg gate_hit_reg;
  reg install_hit_reg;

  always @(posedge clk) begin
    if (!rst_n || boundary) begin
      gate_hit_reg <= 1'b0;
      install_hit_reg <= 1'b0;
    end else begin
      gate_hit_reg <= gate_hit_reg || gate_changed_reg;
      install_hit_reg <= install_hit_reg || install_changed_reg;
    end
  end

  wire gate_hit = gate_hit_reg || gate_changed_reg;
  wire install_hit = install_hit_reg || install_changed_reg;

  // boundary decision
  reg ins_valid_reg;
  reg ins_quiet_reg;
  reg ins_pending_reg;
  reg [3:0] ins_slice_reg;
  reg [3:0] ins_channel_reg;
  reg [K_W-1:0] ins_k_reg;

  wire [ORBIT_W:0] gate_orbits = {{ORBIT_W{1'b0}}, 1'b1} << col_k_reg;
  wire [ORBIT_W:0] gate_last_orbit = gate_orbits - 1'b1;
  wire gate_done = ({1'b0, col_orbit_reg} == gate_last_orbit);
  wire gate_drop = col_valid_reg &&
      (renumber || gate_hit || col_taint_reg || !dec_enable_reg || !gate_mask_reg);
  wire gate_install = col_valid_reg && !gate_drop && gate_done;
  wire gate_continue = col_valid_reg && !gate_drop && !gate_done;
  wire install_drop = ins_valid_reg && (renumber || install_hit);
  wire install_done = ins_valid_reg && !install_drop;
  wire gate_start = !gate_continue && dec_enable_reg && next_valid_reg && !start_held;
  wire gate_valid_next = gate_continue || gate_start;
  wire [3:0] gate_channel_next = gate_continue ? col_channel_reg : next_channel_reg;

  // samples of the collecting channel
  wire gate_valid_now = boundary ? gate_valid_next : col_valid_reg;
  wire [3:0] gate_channel_now = boundary ? gate_channel_next : col_channel_reg;
  wire accept = strobe_reg && gate_valid_now && (phase == gate_channel_now);

  reg [CORR_W-1:0] hold_sample_reg;

  always @(posedge clk) begin
    if (accept) begin
      hold_sample_reg <= sample_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      col_valid_reg <= 1'b0;
      col_slice_reg <= 4'd0;
      col_channel_reg <= 4'd0;
      col_g_reg <= {G_W{1'b0}};
      col_orbit_reg <= {ORBIT_W{1'b0}};
      col_k_reg <= {K_W{1'b0}};
      col_taint_reg <= 1'b0;
      start_slice_reg <= 4'd0;
      start_channel_reg <= 4'd0;
    end else begin
      col_taint_reg <= (col_taint_reg && !boundary) || (accept && taint_reg);
      if (boundary) begin
        col_valid_reg <= gate_valid_next;
        if (gate_continue) begin
          col_orbit_reg <= col_orbit_reg + 1'b1;
        end else if (gate_start) begin
          col_slice_reg <= next_slice_reg;
          col_channel_reg <= next_channel_reg;
          col_g_reg <= next_g_reg;
          col_orbit_reg <= {ORBIT_W{1'b0}};
          col_k_reg <= dec_k_reg;
          if (next_channel_reg != LAST_CHANNEL) begin
            start_slice_reg   <= next_slice_reg;
            start_channel_reg <= next_channel_reg + 1'b1;
          end else begin
            start_slice_reg   <= (next_slice_reg == LAST_SLICE) ? 4'd0 : next_slice_reg + 1'b1;
            start_channel_reg <= 4'd0;
          end
        end else begin
          col_g_reg <= {G_W{1'b0}};
          col_orbit_reg <= {ORBIT_W{1'b0}};
        end
      end
    end
  end

  // The slices pick the learning channel with these at offset 60, so the
  // sample of crossing B of a channel in phase 0 to 2 is picked before the
  // decision. One step ahead they name the next channel whenever the gate
  // may end at B, and the decision corrects them from offset 63 on, in time
  // for every channel in phase 3 or later.
  wire keep_gate = col_valid_reg && !gate_done && (col_channel_reg < SEEN_CHANNELS) &&
      !dec_renumber_reg && !gate_hit && !col_taint_reg && dec_enable_reg && gate_mask_reg;

  reg learn_valid_reg;
  reg [3:0] learn_slice_reg;
  reg [3:0] learn_channel_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_valid_reg   <= 1'b0;
      learn_slice_reg   <= 4'd0;
      learn_channel_reg <= 4'd0;
    end else if (boundary) begin
      learn_valid_reg   <= gate_valid_next;
      learn_slice_reg   <= gate_continue ? col_slice_reg : next_slice_reg;
      learn_channel_reg <= gate_channel_next;
    end else if (speculate_now && !keep_gate) begin
      learn_valid_reg   <= dec_enable_reg && next_valid_reg;
      learn_slice_reg   <= next_slice_reg;
      learn_channel_reg <= next_channel_reg;
    end
  end

  // settled flag of the last boundary, shown with the other status fields
  reg settled_reg;

  always @(posedge clk) begin
    if (!rst_n) settled_reg <= 1'b0;
    else if (boundary) settled_reg <= settled;
  end

  // install orbit
  reg install_start_reg;
  reg [3:0] install_slice_reg;
  reg [3:0] install_channel_reg;

  // A boundary one crossing after B passes the slices' boundary point before
  // install_start could reach them, and it always restarts the crossing
  // numbers, which discards this install. The install then stays silent, so
  // that no write lands in the table of the channel named before.
  always @(posedge clk) begin
    if (!rst_n) begin
      ins_valid_reg <= 1'b0;
      ins_quiet_reg <= 1'b0;
      ins_pending_reg <= 1'b0;
      ins_slice_reg <= 4'd0;
      ins_channel_reg <= 4'd0;
      ins_k_reg <= {K_W{1'b0}};
      install_start_reg <= 1'b0;
      install_slice_reg <= 4'd0;
      install_channel_reg <= 4'd0;
    end else begin
      install_start_reg <= 1'b0;
      if (boundary) begin
        ins_valid_reg   <= gate_install;
        ins_pending_reg <= gate_install;
        ins_quiet_reg   <= 1'b0;
        if (gate_install) begin
          ins_slice_reg <= col_slice_reg;
          ins_channel_reg <= col_channel_reg;
          ins_k_reg <= col_k_reg;
        end
      end else if (ins_pending_reg && start_now) begin
        ins_pending_reg <= 1'b0;
        if (boundary_in_flight) begin
          ins_quiet_reg <= 1'b1;
        end else begin
          install_start_reg   <= 1'b1;
          install_slice_reg   <= ins_slice_reg;
          install_channel_reg <= ins_channel_reg;
        end
      end
    end
  end

  // accumulator read-modify-write, one per crossing
  // read at offset 76 of channel 0 (phase 14 at tag_62), sum one cycle
  // later, add, write at 79, install write out at 80
  wire install_active = ins_valid_reg && !ins_quiet_reg;
  wire rmw_start = rmw_now && (col_valid_reg || install_active);

  reg rmw1_valid_reg;
  reg rmw1_collect_reg;
  reg rmw1_first_reg;
  reg rmw1_install_reg;
  reg [K_W-1:0] rmw1_k_reg;
  reg [CROSSING_W-1:0] rmw1_crossing_reg;
  reg rmw2_valid_reg;
  reg rmw2_collect_reg;
  reg rmw2_install_reg;
  reg [K_W-1:0] rmw2_k_reg;
  reg [CROSSING_W-1:0] rmw2_crossing_reg;
  reg [CORR_W-1:0] rmw2_sample_reg;
  reg [ACC_W-1:0] rmw2_sum_reg;
  reg [ACC_W-1:0] rmw2_base_reg;
  reg rmw3_collect_reg;
  reg rmw3_install_reg;
  reg [K_W-1:0] rmw3_k_reg;
  reg [CROSSING_W-1:0] rmw3_crossing_reg;
  reg [ACC_W-1:0] rmw3_new_sum_reg;
  reg [ACC_W-1:0] rmw3_rounded_reg;

  // the word holds the sum in its low bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] acc_rd_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire acc_write = rmw3_collect_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rmw1_valid_reg   <= 1'b0;
      rmw2_valid_reg   <= 1'b0;
      rmw3_collect_reg <= 1'b0;
      rmw3_install_reg <= 1'b0;
    end else begin
      rmw1_valid_reg   <= rmw_start;
      rmw2_valid_reg   <= rmw1_valid_reg;
      rmw3_collect_reg <= rmw2_valid_reg && rmw2_collect_reg;
      rmw3_install_reg <= rmw2_valid_reg && rmw2_install_reg;
    end
  end

  wire [ACC_W-1:0] sample_wide = {{(ACC_W - CORR_W) {rmw2_sample_reg[CORR_W-1]}}, rmw2_sample_reg};
  wire [ACC_W-1:0] round_half = ({{(ACC_W - 1) {1'b0}}, 1'b1} << rmw2_k_reg) >> 1;
  // the mean of 13-bit samples fits 13 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ACC_W-1:0] mean = $signed(rmw3_rounded_reg) >>> rmw3_k_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    rmw1_collect_reg <= col_valid_reg;
    rmw1_first_reg <= (col_orbit_reg == {ORBIT_W{1'b0}});
    rmw1_install_reg <= install_active;
    rmw1_k_reg <= ins_k_reg;
    rmw1_crossing_reg <= crossing;

    rmw2_collect_reg <= rmw1_collect_reg;
    rmw2_install_reg <= rmw1_install_reg;
    rmw2_k_reg <= rmw1_k_reg;
    rmw2_crossing_reg <= rmw1_crossing_reg;
    rmw2_sample_reg <= hold_sample_reg;
    rmw2_sum_reg <= acc_rd_data[ACC_W-1:0];
    rmw2_base_reg <= rmw1_first_reg ? {ACC_W{1'b0}} : acc_rd_data[ACC_W-1:0];

    rmw3_k_reg <= rmw2_k_reg;
    rmw3_crossing_reg <= rmw2_crossing_reg;
    rmw3_new_sum_reg <= rmw2_base_reg + sample_wide;
    rmw3_rounded_reg <= rmw2_sum_reg + round_half;
  end

  // The read and the write of one crossing are three cycles apart and the
  // reads fifteen, so the port never has two requests in one cycle.
  eb_ram_1p #(
      .DEPTH     (`EB_BUNCH_DEPTH),
      .WIDTH     (WORD_W),
      .ADDR_WIDTH(`EB_BUNCH_ADDR_W)
  ) u_accumulator (
      .clk    (clk),
      .en     (rmw_start || acc_write),
      .we     (acc_write),
      .addr   (acc_write ? rmw3_crossing_reg : crossing),
      .wr_data({{(WORD_W - ACC_W) {1'b0}}, rmw3_new_sum_reg}),
      .rd_data(acc_rd_data)
  );

  // install writes
  reg install_write_reg;
  reg [CROSSING_W-1:0] install_crossing_reg;
  reg [CORR_W-1:0] install_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      install_write_reg <= 1'b0;
    end else begin
      install_write_reg <= rmw3_install_reg;
    end
  end

  always @(posedge clk) begin
    if (rmw3_install_reg) begin
      install_crossing_reg <= rmw3_crossing_reg;
      install_value_reg <= mean[CORR_W-1:0];
    end
  end

  // counters
  reg [31:0] install_count_reg;
  reg [31:0] discard_count_reg;
  reg install_add_reg;
  reg [1:0] discard_add_reg;
  reg discard_reg;

  wire [1:0] drops = {1'b0, gate_drop} + {1'b0, install_drop};

  always @(posedge clk) begin
    if (!rst_n) begin
      install_count_reg <= 32'd0;
      discard_count_reg <= 32'd0;
      install_add_reg <= 1'b0;
      discard_add_reg <= 2'd0;
      discard_reg <= 1'b0;
    end else begin
      discard_reg <= boundary && (gate_drop || install_drop);
      install_add_reg <= boundary && install_done;
      discard_add_reg <= boundary ? drops : 2'd0;
      if (clear_counters) begin
        install_count_reg <= 32'd0;
        discard_count_reg <= 32'd0;
      end else begin
        install_count_reg <= install_count_reg + {31'd0, install_add_reg};
        discard_count_reg <= discard_count_reg + {30'd0, discard_add_reg};
      end
    end
  end

  assign learn_valid = learn_valid_reg;
  assign learn_slice = learn_slice_reg;
  assign learn_channel = learn_channel_reg;
  assign install_start = install_start_reg;
  assign install_slice = install_slice_reg;
  assign install_channel = install_channel_reg;
  assign install_write = install_write_reg;
  assign install_crossing = install_crossing_reg;
  assign install_value = install_value_reg;
  assign learn_collecting = col_valid_reg;
  assign learn_installing = ins_valid_reg;
  assign learn_status_channel = col_g_reg;
  assign learn_status_orbit = col_orbit_reg;
  assign learn_settled = settled_reg;
  assign install_count = install_count_reg;
  assign discard_count = discard_count_reg;
  assign learn_discard = discard_reg;

endmodule
