// Rate meters of every channel, counting crossings whose tower ET is at or
// above the threshold over a gate of orbits. Each slice presents the ET of the
// channel in the phase of tag_79, and a three-stage pipeline compares it, reads
// that channel's counter and writes it back, so a counter is only touched in
// its own phase slot. In the first crossing after a gate ends every counter
// moves to the readable bank and restarts from that crossing's hit. Odd
// slices score no hit in an oversampled crossing.
`include "eb_defs.vh"

module eb_rate_meter #(
    parameter NUM_SLICES = 16
) (
    input wire clk,
    input wire rst_n,

    input wire [          `EB_TAG_W-1:0] tag_79,
    input wire [NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input wire [           `EB_ET_W-1:0] threshold,
    input wire [                   15:0] gate,

    input  wire [ 9:0] rd_channel,
    output wire [15:0] rd_count
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE * NUM_SLICES;
  localparam SLOTS = `EB_CHANNELS_PER_SLICE;
  localparam GROUPS = (CHANNELS + 15) / 16;
  localparam COUNT_W = 16;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};
  localparam [`EB_ET_W-1:0] THRESHOLD_DEFAULT = 1;
  localparam [15:0] GATE_DEFAULT = 16'd1;

  integer i;

  // The crossing, index and flag fields of the tag are not needed here.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_TAG_W-1:0] tag = tag_79;
  /* verilator lint_on UNUSEDSIGNAL */

  // tag fields at offset 79
  wire [`EB_PHASE_W-1:0] tag_phase = tag[`EB_TAG_PHASE];
  wire tag_valid = tag[`EB_TAG_VALID];
  wire crossing_start = tag_valid && (tag_phase == {`EB_PHASE_W{1'b0}});
  wire commit_now = crossing_start && tag[`EB_TAG_COMMIT];
  wire orbit_start_now = crossing_start && tag[`EB_TAG_ORBIT_START];
  wire oversampled = tag[`EB_TAG_OVERSAMPLED];

  reg [`EB_ET_W-1:0] threshold_active_reg;
  reg [15:0] gate_active_reg;
  reg [15:0] orbit_number_reg;
  reg gate_end_crossing_reg;

  // active settings, loaded with the commit at channel 0
  wire [15:0] gate_committed = (gate == 16'd0) ? 16'd1 : gate;
  wire [`EB_ET_W-1:0] threshold_now = commit_now ? threshold : threshold_active_reg;
  wire [15:0] gate_now = commit_now ? gate_committed : gate_active_reg;

  // orbit_number_reg counts the orbit starts since the last gate end, plus one
  wire gate_end_now = orbit_start_now && (orbit_number_reg >= gate_now);
  wire gate_end = crossing_start ? gate_end_now : gate_end_crossing_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_active_reg  <= THRESHOLD_DEFAULT;
      gate_active_reg       <= GATE_DEFAULT;
      orbit_number_reg      <= 16'd1;
      gate_end_crossing_reg <= 1'b0;
    end else begin
      if (commit_now) begin
        threshold_active_reg <= threshold;
        gate_active_reg      <= gate_committed;
      end
      if (orbit_start_now) begin
        orbit_number_reg <= gate_end_now ? 16'd1 : orbit_number_reg + 16'd1;
      end
      if (crossing_start) begin
        gate_end_crossing_reg <= gate_end_now;
      end
    end
  end

  // compare stage
  reg                   compare_valid_reg;
  reg [`EB_PHASE_W-1:0] compare_slot_reg;
  reg                   compare_gate_end_reg;
  reg [ NUM_SLICES-1:0] compare_hit_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_reg <= 1'b0;
    end else begin
      compare_valid_reg <= tag_valid;
    end
  end

  always @(posedge clk) begin
    compare_slot_reg     <= tag_phase;
    compare_gate_end_reg <= gate_end;
    for (i = 0; i < NUM_SLICES; i = i + 1) begin
      compare_hit_reg[i] <= (tower_et[i*`EB_ET_W+:`EB_ET_W] >= threshold_now) &&
          !(oversampled && (i % 2 == 1));
    end
  end

  // read stage
  reg                    update_valid_reg;
  reg  [`EB_PHASE_W-1:0] update_slot_reg;
  reg                    update_gate_end_reg;
  reg  [ NUM_SLICES-1:0] update_hit_reg;

  // A crossing cut short by the first BCR can bring the same slot back in
  // the next cycle, so the read takes the value being written when it matches.
  wire                   bypass = update_valid_reg && (update_slot_reg == compare_slot_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      update_valid_reg <= 1'b0;
    end else begin
      update_valid_reg <= compare_valid_reg;
    end
  end

  always @(posedge clk) begin
    update_slot_reg     <= compare_slot_reg;
    update_gate_end_reg <= compare_gate_end_reg;
    update_hit_reg      <= compare_hit_reg;
  end

  // counters and bank
  wire [CHANNELS*COUNT_W-1:0] bank_flat;

  genvar slice;
  genvar slot;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : g_slice
      reg  [COUNT_W-1:0] count_reg     [0:SLOTS-1];
      reg  [COUNT_W-1:0] bank_reg      [0:SLOTS-1];
      reg  [COUNT_W-1:0] old_count_reg;
      wire [COUNT_W-1:0] stored_count;
      wire [COUNT_W-1:0] new_count;

      assign stored_count = (compare_slot_reg < SLOTS) ? count_reg[compare_slot_reg] : {COUNT_W{1'b0}};

      // write stage
      assign new_count = update_gate_end_reg ? {{(COUNT_W - 1) {1'b0}}, update_hit_reg[slice]} :
          (update_hit_reg[slice] && (old_count_reg != COUNT_MAX)) ? old_count_reg + 1'b1 :
          old_count_reg;

      always @(posedge clk) begin
        old_count_reg <= bypass ? new_count : stored_count;
      end

      always @(posedge clk) begin
        if (!rst_n) begin
          for (i = 0; i < SLOTS; i = i + 1) begin
            count_reg[i] <= {COUNT_W{1'b0}};
            bank_reg[i]  <= {COUNT_W{1'b0}};
          end
        end else if (update_valid_reg && (update_slot_reg < SLOTS)) begin
          count_reg[update_slot_reg] <= new_count;
          if (update_gate_end_reg) begin
            bank_reg[update_slot_reg] <= old_count_reg;
          end
        end
      end

      for (slot = 0; slot < SLOTS; slot = slot + 1) begin : g_slot
        assign bank_flat[(slice*SLOTS+slot)*COUNT_W+:COUNT_W] = bank_reg[slot];
      end
    end
  endgenerate

  // bank read, a 16-way select per group and then across the groups
  wire [GROUPS*16*COUNT_W-1:0] bank_padded;
  reg  [          COUNT_W-1:0] group_reg    [0:GROUPS-1];
  reg  [                  5:0] rd_group_reg;
  reg  [          COUNT_W-1:0] rd_count_reg;

  generate
    if (GROUPS * 16 > CHANNELS) begin : g_pad
      assign bank_padded = {{((GROUPS * 16 - CHANNELS) * COUNT_W) {1'b0}}, bank_flat};
    end else begin : g_no_pad
      assign bank_padded = bank_flat;
    end
  endgenerate

  reg [COUNT_W-1:0] rd_count_next;

  always @(*) begin
    rd_count_next = {COUNT_W{1'b0}};
    for (i = 0; i < GROUPS; i = i + 1) begin
      if ({26'd0, rd_group_reg} == i) begin
        rd_count_next = group_reg[i];
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < GROUPS; i = i + 1) begin
      group_reg[i] <= bank_padded[(i*16+{28'd0, rd_channel[3:0]})*COUNT_W+:COUNT_W];
    end
    rd_group_reg <= rd_channel[9:4];
    rd_count_reg <= rd_count_next;
  end

  assign rd_count = rd_count_reg;

endmodule
