// Final-veto invariant of eb_decide: one identification per channel and window
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_decide_checker #(
    parameter int SLICE = 0
) (
    input logic                  clk,
    input logic                  unit_rst_n,
    input logic                  ports_open,
    // only the phase, commit, valid and mode fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [ `EB_TAG_W-1:0] tag_76,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [`EB_VETO_W-1:0] veto,
    input logic                  dec_id,
    input logic                  dec_mid,
    // the link from the primary, read by odd slices only
    input logic                  link_cand,
    input logic                  link_veto_clear
);

  // Checks start once the reset has reached the unit. In the chip the ports
  // stay closed until rst_n has passed the tree, whatever the start state,
  // and a unit testbench resets the unit from its first cycle.
  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // A disable condition is read with current values, and the reset register
  // has already taken its next value when a property is evaluated, so the
  // sampled value is used. The formatter would break the line apart.
  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam int GAP_MAX = 31;

  // The checker keeps its own active veto. A commit takes effect at the
  // decision of crossing B, whose channel 0 meets the load, so that crossing
  // takes the shadow value directly.
  logic [`EB_VETO_W-1:0] veto_active;
  logic [`EB_VETO_W-1:0] veto_in_force;
  logic tag_valid;
  logic [`EB_PHASE_W-1:0] tag_channel;

  assign tag_valid = tag_76[`EB_TAG_VALID];
  assign tag_channel = tag_76[`EB_TAG_PHASE];
  assign veto_in_force = (tag_valid && tag_76[`EB_TAG_COMMIT] && tag_channel == 0) ? veto : veto_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      veto_active <= `EB_VETO_DEFAULT;
    end else if (tag_valid && tag_76[`EB_TAG_COMMIT] && tag_channel == 0) begin
      veto_active <= veto;
    end
  end

  // align with the outputs at offset 78
  logic [1:0] valid_delay;
  logic [1:0] oversampled_delay;
  logic link_id_delay;
  logic [`EB_PHASE_W-1:0] channel_delay[2];
  logic [`EB_VETO_W-1:0] veto_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= 2'b00;
      oversampled_delay <= 2'b00;
      link_id_delay <= 1'b0;
      channel_delay[0] <= '0;
      channel_delay[1] <= '0;
      veto_delay[0] <= '0;
      veto_delay[1] <= '0;
    end else begin
      valid_delay <= {valid_delay[0], tag_valid};
      oversampled_delay <= {oversampled_delay[0], tag_76[`EB_TAG_OVERSAMPLED]};
      link_id_delay <= link_cand && link_veto_clear;
      channel_delay[0] <= tag_channel;
      channel_delay[1] <= channel_delay[0];
      veto_delay[0] <= veto_in_force;
      veto_delay[1] <= veto_delay[0];
    end
  end

  logic output_valid;
  logic [`EB_PHASE_W-1:0] output_channel;

  assign output_valid   = valid_delay[1];
  assign output_channel = channel_delay[1];

  // per-channel distance to the last identification and its window
  int gap[CHANNELS];
  int window[CHANNELS];
  int channel_gap;
  int channel_window;

  assign channel_gap = (int'(output_channel) < CHANNELS) ? gap[output_channel] : GAP_MAX;
  assign channel_window = (int'(output_channel) < CHANNELS) ? window[output_channel] : 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CHANNELS; i++) begin
        gap[i] <= GAP_MAX;
        window[i] <= 0;
      end
    end else if (output_valid && int'(output_channel) < CHANNELS) begin
      if (dec_id) begin
        gap[output_channel] <= 1;
        window[output_channel] <= int'(veto_delay[1]);
      end else if (gap[output_channel] < GAP_MAX) begin
        gap[output_channel] <= gap[output_channel] + 1;
      end
    end
  end

  // invariants
  a_one_id_per_window :
  assert property (@(posedge clk) (output_valid && dec_id) |-> (channel_gap > channel_window))
  else
    $error(
        "eb_decide: channel %0d identified %0d crossings after its last id, veto window %0d",
        output_channel,
        channel_gap,
        channel_window
    );

  a_no_id_when_masked :
  assert property (@(posedge clk) dec_id |-> !dec_mid)
  else $error("eb_decide: id on a masked crossing of channel %0d", output_channel);

  a_no_id_before_reset :
  assert property (@(posedge clk) dec_id |-> output_valid)
  else $error("eb_decide: id on a crossing from before reset");

  // In an oversampled crossing the partner is identified only where its
  // primary is, whatever its own counter and mask add.
  a_partner_follows_primary :
  assert property (@(posedge clk)
      (SLICE % 2 == 1 && output_valid && oversampled_delay[1] && dec_id) |-> link_id_delay)
  else
    $error(
        "eb_decide slice %0d: partner channel %0d identified without its primary",
        SLICE,
        output_channel
    );

  // an id exactly at the end of a window
  c_id_at_window_end :
  cover property (@(posedge clk) output_valid && dec_id && channel_gap == channel_window + 1);

endmodule

bind eb_decide eb_decide_checker #(
    .SLICE(SLICE)
) u_decide_checker (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ports_open     (`EB_SVA_PORTS_OPEN),
    .tag_76         (tag_76),
    .veto           (veto),
    .dec_id         (dec_id),
    .dec_mid        (dec_mid),
    .link_cand      (s_link_cand),
    .link_veto_clear(s_link_veto_clear)
);
