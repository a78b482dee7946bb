// Formal harness of a pair of eb_decide: primary and partner joined by the link
`include "eb_defs.vh"

module eb_decide_pair_formal (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      tag_start,
    input logic                      tag_cut,
    input logic                      tag_commit,
    input logic                      tag_mode,
    input logic                      cfg_write,
    input logic                      cfg_read,
    input logic [`EB_CFG_ADDR_W-1:0] cfg_addr,
    input logic [              31:0] cfg_wdata,
    input logic [               3:0] cfg_wstrb,
    input logic [               1:0] peak,
    input logic [               1:0] peak_mid,
    input logic [       `EB_Y_W-1:0] peak_y_primary,
    input logic [       `EB_Y_W-1:0] peak_y_partner,
    input logic [               1:0] sat_now,
    input logic [               1:0] sat_next,
    input logic [               1:0] sat_pulse,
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

  // Legal tag_76 stream as in the single-unit harness. The mode, like the
  // commit bit, is fixed for a crossing and free from one to the next.
  logic                   tag_valid_reg;
  logic [`EB_PHASE_W-1:0] tag_phase_reg;
  logic                   tag_commit_reg;
  logic                   tag_mode_reg;
  logic [  `EB_TAG_W-1:0] tag_76;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_valid_reg  <= 1'b0;
      tag_phase_reg  <= '0;
      tag_commit_reg <= 1'b0;
      tag_mode_reg   <= 1'b0;
    end else if (!tag_valid_reg) begin
      tag_valid_reg  <= tag_start;
      tag_commit_reg <= tag_start && tag_commit;
      tag_mode_reg   <= tag_start && tag_mode;
    end else if (tag_phase_reg == LAST_PHASE || tag_cut) begin
      tag_phase_reg  <= '0;
      tag_commit_reg <= tag_commit;
      tag_mode_reg   <= tag_mode;
    end else begin
      tag_phase_reg <= tag_phase_reg + 1'b1;
    end
  end

  always_comb begin
    tag_76 = '0;
    tag_76[`EB_TAG_PHASE] = tag_phase_reg;
    tag_76[`EB_TAG_COMMIT] = tag_commit_reg;
    tag_76[`EB_TAG_VALID] = tag_valid_reg;
    tag_76[`EB_TAG_OVERSAMPLED] = tag_mode_reg;
  end

  // slice 0 drives the link, slice 1 reads it
  wire [1:0] dec_id;
  wire [1:0] dec_mid;
  wire link_cand;
  wire link_veto_clear;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] dec_peak;
  wire [1:0] dec_sat;
  wire [1:0] dec_satpulse;
  wire [31:0] cfg_rdata_primary;
  wire [31:0] cfg_rdata_partner;
  wire partner_link_cand;
  wire partner_link_veto_clear;
  /* verilator lint_on UNUSEDSIGNAL */

  eb_decide #(
      .SLICE(0)
  ) u_primary (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (cfg_rdata_primary),
      .tag_76           (tag_76),
      .peak             (peak[0]),
      .peak_mid         (peak_mid[0]),
      .peak_y           (peak_y_primary),
      .sat_now          (sat_now[0]),
      .sat_next         (sat_next[0]),
      .sat_pulse        (sat_pulse[0]),
      .decision_table   (decision_table),
      .veto             (veto),
      .dec_id           (dec_id[0]),
      .dec_peak         (dec_peak[0]),
      .dec_sat          (dec_sat[0]),
      .dec_satpulse     (dec_satpulse[0]),
      .dec_mid          (dec_mid[0]),
      .m_link_cand      (link_cand),
      .m_link_veto_clear(link_veto_clear),
      .s_link_cand      (1'b0),
      .s_link_veto_clear(1'b0)
  );

  eb_decide #(
      .SLICE(1)
  ) u_partner (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (cfg_rdata_partner),
      .tag_76           (tag_76),
      .peak             (peak[1]),
      .peak_mid         (peak_mid[1]),
      .peak_y           (peak_y_partner),
      .sat_now          (sat_now[1]),
      .sat_next         (sat_next[1]),
      .sat_pulse        (sat_pulse[1]),
      .decision_table   (decision_table),
      .veto             (veto),
      .dec_id           (dec_id[1]),
      .dec_peak         (dec_peak[1]),
      .dec_sat          (dec_sat[1]),
      .dec_satpulse     (dec_satpulse[1]),
      .dec_mid          (dec_mid[1]),
      .m_link_cand      (partner_link_cand),
      .m_link_veto_clear(partner_link_veto_clear),
      .s_link_cand      (link_cand),
      .s_link_veto_clear(link_veto_clear)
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
  logic [1:0] mode_delay;
  logic [`EB_PHASE_W-1:0] channel_delay[2];
  logic [`EB_VETO_W-1:0] veto_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_delay <= '0;
      mode_delay <= '0;
      channel_delay[0] <= '0;
      channel_delay[1] <= '0;
      veto_delay[0] <= '0;
      veto_delay[1] <= '0;
    end else begin
      valid_delay <= {valid_delay[0], tag_valid_reg};
      mode_delay <= {mode_delay[0], tag_mode_reg};
      channel_delay[0] <= tag_phase_reg;
      channel_delay[1] <= channel_delay[0];
      veto_delay[0] <= veto_in_force;
      veto_delay[1] <= veto_delay[0];
    end
  end

  logic output_valid;
  logic output_mode;
  logic [`EB_PHASE_W-1:0] output_channel;

  assign output_valid   = valid_delay[1];
  assign output_mode    = mode_delay[1];
  assign output_channel = channel_delay[1];

  // Per slice and channel, crossings since the last identification (16 means
  // none within reach) and the veto that identification loaded. The counter
  // of a channel is zero at a decision exactly when since >= window.
  logic [4:0] since_reg[2][CHANNELS];
  logic [`EB_VETO_W-1:0] window_reg[2][CHANNELS];
  logic [4:0] channel_since[2];
  logic [`EB_VETO_W-1:0] channel_window[2];
  logic [1:0] clear_now;

  for (genvar s = 0; s < 2; s++) begin : g_track
    assign channel_since[s]  = since_reg[s][output_channel];
    assign channel_window[s] = window_reg[s][output_channel];
    assign clear_now[s]      = channel_since[s] >= 5'(channel_window[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        for (int i = 0; i < CHANNELS; i++) begin
          since_reg[s][i]  <= NEVER;
          window_reg[s][i] <= '0;
        end
      end else if (output_valid) begin
        if (dec_id[s]) begin
          since_reg[s][output_channel]  <= '0;
          window_reg[s][output_channel] <= veto_delay[1];
        end else if (channel_since[s] != NEVER) begin
          since_reg[s][output_channel] <= channel_since[s] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // one identification per window on both slices, across mode changes
      a_primary_window : assert (!(output_valid && dec_id[0]) || clear_now[0]);
      a_partner_window : assert (!(output_valid && dec_id[1]) || clear_now[1]);
      a_no_id_when_masked : assert (!(dec_id[0] && dec_mid[0]) && !(dec_id[1] && dec_mid[1]));
      a_no_id_before_valid : assert (!(|dec_id) || output_valid);

      // in oversampled crossings the partner takes the primary's decision
      a_partner_follows :
      assert (!(output_valid && output_mode && !dec_mid[1] && clear_now[1]) || dec_id[1] == dec_id[0]);
      a_partner_only_with_primary :
      assert (!(output_valid && output_mode && dec_id[1]) || dec_id[0]);
    end
  end

  // Induction helpers: both units match the harness pipeline and windows.
  function automatic logic [`EB_VETO_W-1:0] veto_left(logic [4:0] since,
                                                      logic [`EB_VETO_W-1:0] window);
    return (since < 5'(window)) ? window - since[`EB_VETO_W-1:0] : '0;
  endfunction

  logic [4:0] output_since_next[2];
  logic [CHANNELS-1:0] count_ok[2];
  logic [`EB_VETO_W-1:0] count_of[2][CHANNELS];

  for (genvar i = 0; i < CHANNELS; i++) begin : g_count
    assign count_of[0][i] = u_primary.count_reg[i];
    assign count_of[1][i] = u_partner.count_reg[i];
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      output_since_next[s] = (channel_since[s] == NEVER) ? NEVER : channel_since[s] + 1'b1;
      for (int i = 0; i < CHANNELS; i++) begin
        if (output_valid && int'(output_channel) == i) begin
          count_ok[s][i] = count_of[s][i] ==
              (dec_id[s] ? veto_delay[1] : veto_left(output_since_next[s], window_reg[s][i]));
        end else begin
          count_ok[s][i] = count_of[s][i] == veto_left(since_reg[s][i], window_reg[s][i]);
        end
        if (since_reg[s][i] > NEVER) count_ok[s][i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      h_phase :
      assert (tag_phase_reg <= LAST_PHASE && channel_delay[0] <= LAST_PHASE &&
          channel_delay[1] <= LAST_PHASE);
      h_veto_active :
      assert (u_primary.veto_active_reg == veto_active_reg &&
          u_partner.veto_active_reg == veto_active_reg);
      h_stage_1 :
      assert (u_primary.valid_1_reg == valid_delay[0] && u_partner.valid_1_reg == valid_delay[0] &&
          (!valid_delay[0] || (u_primary.channel_1_reg == channel_delay[0] &&
          u_partner.channel_1_reg == channel_delay[0])));
      h_stage_1_mode :
      assert (!valid_delay[0] || u_partner.g_partner.oversampled_1_reg == mode_delay[0]);
      h_stage_1_veto : assert (!valid_delay[0] || veto_delay[0] == veto_active_reg);
      h_veto_clear :
      assert (u_primary.veto_clear_1_reg == (u_primary.count_reg[u_primary.channel_1_reg] == '0) &&
          u_partner.veto_clear_1_reg == (u_partner.count_reg[u_partner.channel_1_reg] == '0));
      h_counts : assert (&count_ok[0] && &count_ok[1]);
    end
  end

  // reachability
  always_ff @(posedge clk) begin
    if (started && rst_n) begin
      // the interface example: the partner's own window still runs when the
      // primary is identified in an oversampled crossing
      c_partner_vetoed_after_mode :
      cover (output_valid && output_mode && dec_id[0] && !dec_id[1] && !dec_mid[1] &&
          channel_window[1] == 4'd3 && channel_since[1] == 5'd1);
      c_partner_follows : cover (output_valid && output_mode && dec_id[0] && dec_id[1]);
      c_partner_own_id : cover (output_valid && !output_mode && dec_id[1] && !dec_id[0]);
    end
  end

endmodule
