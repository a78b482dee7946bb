// Cover points of the slice units from the pedestal to the calibration
`include "eb_defs.vh"

// The cover modules of the slice units and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_ped_cover (
    input logic clk,
    input logic unit_rst_n,
    input logic track,
    input logic step_up,
    input logic step_down
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  c_step_up :
  cover property (@(posedge clk) disable iff (!rst_n) track && step_up);

  c_step_down :
  cover property (@(posedge clk) disable iff (!rst_n) track && step_down);

  c_dead_band :
  cover property (@(posedge clk) disable iff (!rst_n) track && !step_up && !step_down);

endmodule

module eb_fir_cover (
    input logic                     clk,
    input logic                     unit_rst_n,
    input logic [`EB_FIR_SUM_W-1:0] total,
    input logic [   `EB_DROP_W-1:0] drop,
    input logic                     overflow
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  wire negative = total[`EB_FIR_SUM_W-1];

  // Covergroups here are sampled from a clocked block, because with a clocking
  // event the simulator reads the coverpoints after the edge's register updates.
  // every drop on a sum that it shifts
  covergroup fir_drop_cg;
    drop: coverpoint drop {bins drop[] = {[0 : 15]};}
  endgroup

  fir_drop_cg drop_cover = new;

  always @(posedge clk) if (rst_n && total != 0) drop_cover.sample();

  c_clip_low :
  cover property (@(posedge clk) disable iff (!rst_n) negative);

  c_clip_high :
  cover property (@(posedge clk) disable iff (!rst_n) !negative && overflow);

endmodule

module eb_peak_cover (
    input logic               clk,
    input logic               unit_rst_n,
    input logic               valid,
    input logic               peak_found,
    input logic [`EB_Y_W-1:0] last_y,
    input logic [`EB_Y_W-1:0] next_y
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // a flat top of two equal outputs peaks on the first
  c_flat_top :
  cover property (@(posedge clk) disable iff (!rst_n) valid && peak_found && last_y == next_y);

endmodule

module eb_sat_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   orbit_start_0,
    input logic                   mask_1,
    input logic                   valid_2,
    input logic [`EB_PHASE_W-1:0] channel_2,
    input logic                   start
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // orbit start and mask of the crossing in the start stage, two cycles after tag_24
  logic orbit_start_1_reg;
  logic orbit_start;
  logic mask_2_reg;

  always_ff @(posedge clk) begin
    orbit_start_1_reg <= orbit_start_0;
    orbit_start <= orbit_start_1_reg;
    mask_2_reg <= mask_1;
  end

  // Per channel: no unmasked sample yet since reset, and a start in the crossing before.
  logic [15:0] clean_reg;
  logic [15:0] started_reg;
  wire  [15:0] channel_bit = 16'(1) << channel_2;
  wire         first_unmasked = |(clean_reg & channel_bit);
  wire         after_start = |(started_reg & channel_bit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clean_reg   <= '1;
      started_reg <= '0;
    end else if (valid_2) begin
      if (!mask_2_reg) clean_reg <= clean_reg & ~channel_bit;
      started_reg <= start ? (started_reg | channel_bit) : (started_reg & ~channel_bit);
    end
  end

  c_start_first_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) valid_2 && start && first_unmasked);

  c_start_orbit_first :
  cover property (@(posedge clk) disable iff (!rst_n) valid_2 && start && orbit_start);

  c_start_orbit_last :
  cover property (@(posedge clk) disable iff (!rst_n) valid_2 && after_start && orbit_start);

endmodule

module eb_decide_cover (
    input logic       clk,
    input logic       unit_rst_n,
    input logic       valid,
    input logic [4:0] table_index,
    input logic       table_hit,
    input logic       mid,
    input logic       candidate,
    input logic       count_zero
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // Index {range, peak[n], sat[n], sat[n+1]}. Outside the SAT range the sat
  // bits are always clear, and sat[n] and sat[n+1] are never set together.
  covergroup decision_cg;
    entry: coverpoint table_index {
      bins low = {5'b00_000};
      bins low_peak = {5'b00_100};
      bins mid = {5'b01_000};
      bins mid_peak = {5'b01_100};
      bins high = {5'b10_000};
      bins high_peak = {5'b10_100};
      bins sat_pulse = {5'b11_000};
      bins sat_next = {5'b11_001};
      bins sat_now = {5'b11_010};
      bins sat_pulse_peak = {5'b11_100};
      bins sat_next_peak = {5'b11_101};
      bins sat_now_peak = {5'b11_110};
    }
  endgroup

  decision_cg table_cover = new;

  always @(posedge clk) if (rst_n && valid) table_cover.sample();

  // an entry that would identify, blocked by the identification mask
  c_masked_candidate :
  cover property (@(posedge clk) disable iff (!rst_n) valid && table_hit && mid);

  // a candidate blocked by the final veto
  c_final_veto :
  cover property (@(posedge clk) disable iff (!rst_n) valid && candidate && !count_zero);

endmodule

module eb_cal_cover (
    input logic                clk,
    input logic                unit_rst_n,
    input logic                valid_0,
    input logic                negative,
    input logic                overflow,
    input logic [`EB_ET_W-1:0] clipped,
    input logic [`EB_ET_W-1:0] cut
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // valid bit of the crossing in the clip stage, five cycles after tag_60
  logic [4:0] valid_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) valid_reg <= '0;
    else valid_reg <= {valid_reg[3:0], valid_0};
  end

  wire valid = valid_reg[4];

  c_noise_cut :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && !negative && !overflow && clipped != 0 && clipped < cut);

  c_full_scale :
  cover property (@(posedge clk) disable iff (!rst_n) valid && !negative && overflow);

endmodule

bind eb_ped eb_ped_cover u_ped_cover (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .track     (s3_track_reg),
    .step_up   (step_up),
    .step_down (step_down)
);

bind eb_fir eb_fir_cover u_fir_cover (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .total     (total_reg),
    .drop      (drop_pipe_reg[SIDE_DELAY-1]),
    .overflow  (overflow)
);

bind eb_peak eb_peak_cover u_peak_cover (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .valid     (tag_valid),
    .peak_found(peak_found),
    .last_y    (last_y),
    .next_y    (fir_y)
);

bind eb_sat eb_sat_cover u_sat_cover (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .orbit_start_0(tag_24[`EB_TAG_ORBIT_START]),
    .mask_1       (mask_1_reg),
    .valid_2      (valid_2_reg),
    .channel_2    (channel_2_reg),
    .start        (start)
);

bind eb_decide eb_decide_cover u_decide_cover (
    .clk(clk),
    .unit_rst_n(rst_n),
    .valid(tag_valid),
    .table_index({
      sat_pulse ? `EB_RANGE_SAT : (above_high ? `EB_RANGE_HIGH : (above_mid ? `EB_RANGE_MID : `EB_RANGE_LOW)),
      flags
    }),
    .table_hit(candidate_range),
    .mid(peak_mid),
    .candidate(candidate_next),
    .count_zero(veto_clear_next)
);

bind eb_cal eb_cal_cover u_cal_cover (
    .clk       (clk),
    .unit_rst_n(rst_n),
    .valid_0   (tag_60[`EB_TAG_VALID]),
    .negative  (negative_5_reg),
    .overflow  (overflow),
    .clipped   (clipped),
    .cut       (cut_5_reg)
);
