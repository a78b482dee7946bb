// Cover points of the oversampled input mode
`include "eb_defs.vh"

// The cover modules of the mode and their binds share this file.
/* verilator lint_off DECLFILENAME */

// Each untimed reason of the time estimate, in an oversampled crossing where
// it is the only condition that fails at its stage
module eb_subtime_cover (
    input logic clk,
    input logic unit_rst_n,
    input logic oversampled_60,
    input logic oversampled_76,
    input logic valid_61,
    input logic clipped,
    input logic same_set,
    input logic same_correction,
    input logic values_ok_62,
    input logic denominator_positive,
    input logic ok_77,
    input logic pulse_77,
    input logic pulse_previous_77,
    input logic link_pulse_77
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // mode of the crossing at offsets 61, 62 and 77
  logic oversampled_61;
  logic oversampled_62;
  logic oversampled_77;

  always_ff @(posedge clk) begin
    oversampled_61 <= oversampled_60;
    oversampled_62 <= oversampled_61;
    oversampled_77 <= oversampled_76;
  end

  wire value_stage = oversampled_61 && valid_61;
  wire late_saturated = pulse_77 || pulse_previous_77;

  c_untimed_clipped :
  cover property (@(posedge clk) disable iff (!rst_n)
      value_stage && clipped && same_set && same_correction);

  c_untimed_set_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      value_stage && !clipped && !same_set && same_correction);

  c_untimed_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      value_stage && !clipped && same_set && !same_correction);

  c_untimed_denominator :
  cover property (@(posedge clk) disable iff (!rst_n)
      oversampled_62 && values_ok_62 && !denominator_positive);

  c_untimed_primary_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      oversampled_77 && ok_77 && link_pulse_77 && !late_saturated);

  c_untimed_late_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      oversampled_77 && ok_77 && late_saturated && !link_pulse_77);

endmodule

// Time words of a partner slice
module eb_time_word_cover #(
    parameter int SLICE = 0
) (
    input logic                    clk,
    input logic                    unit_rst_n,
    input logic                    oversampled,
    input logic                    valid,
    input logic                    dec_id,
    input logic                    dec_peak,
    input logic                    time_ok,
    input logic [`EB_TIME_T_W-1:0] time_t
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  wire partner = (SLICE % 2 == 1) && oversampled && valid;
  wire timed = partner && dec_id && time_ok;

  // a late pulse that the estimate could time, with the partner not identified
  c_untimed_not_identified :
  cover property (@(posedge clk) disable iff (!rst_n) partner && dec_peak && time_ok && !dec_id);

  c_time_minus_8 :
  cover property (@(posedge clk) disable iff (!rst_n) timed && $signed(time_t) == -`EB_TIME_LIMIT);

  c_time_zero :
  cover property (@(posedge clk) disable iff (!rst_n) timed && time_t == '0);

  c_time_plus_8 :
  cover property (@(posedge clk) disable iff (!rst_n) timed && $signed(time_t) == `EB_TIME_LIMIT);

endmodule

// Identifications of a partner slice against its primary's
module eb_pair_cover #(
    parameter int SLICE = 0
) (
    input logic clk,
    input logic unit_rst_n,
    input logic oversampled,
    input logic valid_1,
    input logic mid_1,
    input logic link_cand,
    input logic link_veto_clear,
    input logic identified
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // mode of the crossing in the veto stage
  logic oversampled_1;

  always_ff @(posedge clk) oversampled_1 <= oversampled;

  // The partner's own counter still runs from an identification made in
  // normal mode, so it misses one that the primary makes.
  c_partner_vetoed_after_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n)
      SLICE % 2 == 1 && valid_1 && oversampled_1 && link_cand && link_veto_clear && !mid_1 &&
      !identified);

endmodule

// Mode commits as a setup change of the partner channels
module eb_mode_commit_cover #(
    parameter int SLICE = 0
) (
    input logic                 clk,
    input logic                 unit_rst_n,
    input logic [`EB_TAG_W-1:0] tag_50,
    input logic                 mode_changed
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  wire crossing_start = tag_50[`EB_TAG_VALID] && tag_50[`EB_TAG_PHASE] == '0;
  wire mode_commit = (SLICE % 2 == 1) && crossing_start && mode_changed;

  c_mode_to_oversampled :
  cover property (@(posedge clk) disable iff (!rst_n) mode_commit && tag_50[`EB_TAG_OVERSAMPLED]);

  c_mode_to_normal :
  cover property (@(posedge clk) disable iff (!rst_n) mode_commit && !tag_50[`EB_TAG_OVERSAMPLED]);

endmodule

bind eb_subtime eb_subtime_cover u_subtime_cover (
    .clk                 (clk),
    .unit_rst_n          (rst_n),
    .oversampled_60      (tag_60[`EB_TAG_OVERSAMPLED]),
    .oversampled_76      (tag_76[`EB_TAG_OVERSAMPLED]),
    .valid_61            (valid_61_reg),
    .clipped             (clipped),
    .same_set            (same_set),
    .same_correction     (same_correction),
    .values_ok_62        (values_ok_62_reg),
    .denominator_positive(denominator_positive),
    .ok_77               (ok_delay_reg[DELAY-1]),
    .pulse_77            (pulse_77_reg),
    .pulse_previous_77   (pulse_previous_77_reg),
    .link_pulse_77       (link_pulse_77_reg)
);

bind eb_cal eb_time_word_cover #(
    .SLICE(SLICE)
) u_time_word_cover (
    .clk        (clk),
    .unit_rst_n (rst_n),
    .oversampled(tag_78[`EB_TAG_OVERSAMPLED]),
    .valid      (tag_78[`EB_TAG_VALID]),
    .dec_id     (dec_id),
    .dec_peak   (dec_peak),
    .time_ok    (time_ok),
    .time_t     (time_t)
);

bind eb_decide eb_pair_cover #(
    .SLICE(SLICE)
) u_pair_cover (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .oversampled    (tag_76[`EB_TAG_OVERSAMPLED]),
    .valid_1        (valid_1_reg),
    .mid_1          (mid_1_reg),
    .link_cand      (s_link_cand),
    .link_veto_clear(s_link_veto_clear),
    .identified     (identified)
);

bind eb_bunch_ped eb_mode_commit_cover #(
    .SLICE(SLICE)
) u_mode_commit_cover (
    .clk         (clk),
    .unit_rst_n  (rst_n),
    .tag_50      (tag_50),
    .mode_changed(mode_changed)
);
