// Formal harness of eb_decide: final veto and identification gating
`include "eb_defs.vh"

module eb_decide_formal (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tag_start,
    input logic                      tag_cut,
    input logic                      tag_commit,
    input logic                      cfg_write,
    input logic                      cfg_read,
    input logic [`EB_CFG_ADDR_W-1:0] cfg_addr,
    input logic [              31:0] cfg_wdata,
    input logic [               3:0] cfg_wstrb,
    input logic                      peak,
    input logic                      peak_mid,
    input logic [       `EB_Y_W-1:0] peak_y,
    input logic                      sat_now,
    input logic                      sat_next,
    input logic                      sat_pulse,
    input logic [   `EB_TABLE_W-1:0] decision_table,
    input logic [    `EB_VETO_W-1:0] veto
);

  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam logic [`EB_PHASE_W-1:0] LAST_PHASE = `EB_PHASES - 1;
  localparam logic [4:0] NEVER = 5'd16;

  // reset in the first cycle
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) assume (!rst_n);
  end

  // Legal tag_76 stream. The chain shows zero tags until the first tag made
  // after reset arrives; from then on the phase counts 0 to 14, and we also
  // let a BCR cut any crossing short. The commit bit holds for a crossing.
  logic                   tag_valid_reg;
  logic [`EB_PHASE_W-1:0] tag_phase_reg;
  logic                   tag_commit_reg;
  logic [  `EB_TAG_W-1:0] tag_76;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg  <= 1'b0;
      tag_phase_reg  <= '0;
      tag_commit_reg <= 1'b0;
    end else if (!tag_valid_reg) begin
      tag_valid_reg  <= tag_start;
      tag_commit_reg <= tag_start && tag_commit;
    end else if (tag_phase_reg == LAST_PHASE || tag_cut) begin
      tag_phase_reg  <= '0;
      tag_commit_reg <= tag_commit;
    end else begin
      tag_phase_reg <= tag_phase_reg + 1'b1;
    end
  end

  always_comb begin
    tag_76 = '0;
    tag_76[`EB_TAG_PHASE] = tag_phase_reg;
    tag_76[`EB_TAG_COMMIT] = tag_commit_reg;
    tag_76[`EB_TAG_VALID] = tag_valid_reg;
  end

  wire dec_id;
  wire dec_peak;
  wire dec_sat;
  wire dec_satpulse;
  wire dec_mid;
  wire [31:0] cfg_rdata;

  eb_decide #(
      .SLICE(0)
  ) u_decide (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .cfg_rdata     (cfg_rdata),
      .tag_76        (tag_76),
      .peak          (peak),
      .peak_mid      (peak_mid),
      .peak_y        (peak_y),
      .sat_now       (sat_now),
      .sat_next      (sat_next),
      .sat_pulse     (sat_pulse),
      .decision_table(decision_table),
      .veto          (veto),
      .dec_id        (dec_id),
      .dec_peak      (dec_peak),
      .dec_sat       (dec_sat),
      .dec_satpulse  (dec_satpulse),
      .dec_mid       (dec_mid)
  );

  // veto in force for the decision of each crossing
  logic [`EB_VETO_W-1:0] veto_active_reg;
  logic [`EB_VETO_W-1:0] veto_in_force;
  logic                  commit_globals;

  assign commit_globals = tag_valid_reg && tag_commit_reg && tag_phase_reg == '0;
  assign veto_in_force  = commit_globals ? veto : veto_active_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) veto_active_reg <= `EB_VETO_DEFAULT;
    else if (commit_globals) veto_active_reg <= veto;
  end

  // align with dec_* at offset 78
  logic [1:0] valid_delay;
  logic [`EB_PHASE_W-1:0] channel_delay[2];
  logic [`EB_VETO_W-1:0] veto_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
      channel_delay[0] <= '0;
      channel_delay[1] <= '0;
      veto_delay[0] <= '0;
      veto_delay[1] <= '0;
    end else begin
      valid_delay <= {valid_delay[0], tag_valid_reg};
      channel_delay[0] <= tag_phase_reg;
      channel_delay[1] <= channel_delay[0];
      veto_delay[0] <= veto_in_force;
      veto_delay[1] <= veto_delay[0];
    end
  end

  logic output_valid;
  logic [`EB_PHASE_W-1:0] output_channel;

  assign output_valid   = valid_delay[1];
  assign output_channel = channel_delay[1];

  // Crossings of each channel since its last identification (16 means none
  // within reach) and the veto loaded by that identification.
  logic [4:0] since_reg[CHANNELS];
  logic [`EB_VETO_W-1:0] window_reg[CHANNELS];
  logic [4:0] channel_since;
  logic [`EB_VETO_W-1:0] channel_window;

  assign channel_since  = since_reg[output_channel];
  assign channel_window = window_reg[output_channel];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < CHANNELS; i++) begin
        since_reg[i]  <= NEVER;
        window_reg[i] <= '0;
      end
    end else if (output_valid) begin
      if (dec_id) begin
        since_reg[output_channel]  <= '0;
        window_reg[output_channel] <= veto_delay[1];
      end else if (channel_since != NEVER) begin
        since_reg[output_channel] <= channel_since + 1'b1;
      end
    end
  end

  // IV-01 and the gating of identifications
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      a_one_id_per_window :
      assert (!(output_valid && dec_id) || channel_since >= 5'(channel_window));
      a_no_id_when_masked : assert (!dec_id || !dec_mid);
      a_no_id_before_valid : assert (!dec_id || output_valid);
    end
  end

  // Induction helpers: the harness pipeline and windows match the counters
  // of the design, so k-induction closes in a few steps.
  function automatic logic [`EB_VETO_W-1:0] veto_left(logic [4:0] since,
                                                      logic [`EB_VETO_W-1:0] window);
    return (since < 5'(window)) ? window - since[`EB_VETO_W-1:0] : '0;
  endfunction

  logic [4:0] output_since_next;
  logic [CHANNELS-1:0] count_ok;

  assign output_since_next = (channel_since == NEVER) ? NEVER : channel_since + 1'b1;

  always_comb begin
    for (int i = 0; i < CHANNELS; i++) begin
      if (output_valid && int'(output_channel) == i) begin
        count_ok[i] = u_decide.count_reg[i] ==
            (dec_id ? veto_delay[1] : veto_left(output_since_next, window_reg[i]));
      end else begin
        count_ok[i] = u_decide.count_reg[i] == veto_left(since_reg[i], window_reg[i]);
      end
      if (since_reg[i] > NEVER) count_ok[i] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_phase :
      assert (tag_phase_reg <= LAST_PHASE && channel_delay[0] <= LAST_PHASE &&
          channel_delay[1] <= LAST_PHASE);
      h_veto_active : assert (u_decide.veto_active_reg == veto_active_reg);
      h_stage_1 :
      assert (u_decide.valid_1_reg == valid_delay[0] &&
          (!valid_delay[0] || u_decide.channel_1_reg == channel_delay[0]));
      h_stage_1_veto : assert (!valid_delay[0] || veto_delay[0] == veto_active_reg);
      h_counts : assert (&count_ok);
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      c_id_at_window_end :
      cover (output_valid && dec_id && channel_since == 5'(channel_window) && channel_window == 4'd3);
      c_id_after_commit :
      cover (output_valid && dec_id && channel_since == 5'(channel_window) && channel_window != 4'd2);
    end
  end

endmodule
