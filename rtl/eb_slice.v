// One slice: input lane to result word for 15 channels
`include "eb_defs.vh"

module eb_slice #(
    parameter SLICE = 0
) (
    input  wire                        clk,
    // one reset per unit, each from a register of the reset tree
    input  wire [`EB_SLICE_RESETS-1:0] rst_n,
    input  wire [      `EB_LANE_W-1:0] s_lane_data,
    input  wire [       `EB_TAG_W-1:0] tag_0,
    input  wire [       `EB_TAG_W-1:0] tag_20,
    input  wire [       `EB_TAG_W-1:0] tag_22,
    input  wire [       `EB_TAG_W-1:0] tag_23,
    input  wire [       `EB_TAG_W-1:0] tag_24,
    input  wire [       `EB_TAG_W-1:0] tag_50,
    input  wire [       `EB_TAG_W-1:0] tag_52,
    input  wire [       `EB_TAG_W-1:0] tag_53,
    input  wire [       `EB_TAG_W-1:0] tag_60,
    input  wire [       `EB_TAG_W-1:0] tag_76,
    input  wire [       `EB_TAG_W-1:0] tag_78,
    input  wire [       `EB_TAG_W-1:0] tag_79,
    input  wire [  `EB_CROSSING_W-1:0] orbit_length,
    input  wire                        clear_flags,
    input  wire                        clear_counters,
    input  wire [       `EB_RAW_W-1:0] sat_code,
    input  wire [      `EB_VETO_W-1:0] veto,
    input  wire [     `EB_TABLE_W-1:0] decision_table,
    input  wire                        spy_source,
    input  wire                        spy_on_accept,
    input  wire                        spy_on_test_pulse,
    input  wire [                 7:0] spy_post,
    input  wire                        playback_enable,
    input  wire [                 4:0] playback_length,
    input  wire                        spy_trigger,
    input  wire                        spy_arm,
    input  wire                        acc_valid,
    input  wire                        tp_fire,
    input  wire                        learn_valid,
    input  wire [                 3:0] learn_slice,
    input  wire [     `EB_PHASE_W-1:0] learn_channel,
    input  wire                        install_start,
    input  wire [                 3:0] install_slice,
    input  wire [     `EB_PHASE_W-1:0] install_channel,
    input  wire                        install_write,
    input  wire [  `EB_CROSSING_W-1:0] install_crossing,
    input  wire [      `EB_CORR_W-1:0] install_value,
    input  wire                        table_req,
    input  wire                        table_write,
    input  wire [                 3:0] table_slice,
    input  wire [     `EB_PHASE_W-1:0] table_channel,
    input  wire [  `EB_CROSSING_W-1:0] table_crossing,
    input  wire [      `EB_CORR_W-1:0] table_wdata,
    input  wire [      `EB_CORR_W-1:0] table_wmask,
    input  wire                        cfg_write,
    input  wire                        cfg_read,
    input  wire                        cfg_set_write,
    input  wire                        cfg_set_read,
    input  wire [  `EB_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [                31:0] cfg_wdata,
    input  wire [                 3:0] cfg_wstrb,
    output wire [                31:0] cfg_rdata,
    output wire [      `EB_LANE_W-1:0] sample_word,
    output wire [      `EB_LANE_W-1:0] result_word,
    output wire [        `EB_ET_W-1:0] tower_et,
    output wire                        lane_locked,
    output wire                        lane_error,
    output wire                        channel_error,
    output wire                        learn_strobe,
    output wire [      `EB_CORR_W-1:0] learn_s,
    output wire                        learn_taint,
    output wire                        gate_changed,
    output wire                        install_changed,
    output wire                        table_ack,
    output wire [      `EB_CORR_W-1:0] table_rdata,
    // pair link, from the primary of slice 2p to its partner 2p+1
    output wire [         `EB_Y_W-1:0] m_link_y,
    output wire                        m_link_corrected,
    output wire                        m_link_satpulse,
    output wire                        m_link_cand,
    output wire                        m_link_veto_clear,
    // only an odd slice reads the link of its primary
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [         `EB_Y_W-1:0] s_link_y,
    input  wire                        s_link_corrected,
    input  wire                        s_link_satpulse,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_link_cand,
    input  wire                        s_link_veto_clear
);

  // unit read data
  wire [31:0] align_rdata;
  wire [31:0] ped_rdata;
  wire [31:0] fir_rdata;
  wire [31:0] sat_rdata;
  wire [31:0] peak_rdata;
  wire [31:0] decide_rdata;
  wire [31:0] cal_rdata;
  wire [31:0] playback_rdata;
  wire [31:0] spy_rdata;
  wire [31:0] bunch_rdata;

  // setup reports of a commit
  wire align_setup_changed;
  wire [`EB_PHASE_W-1:0] align_setup_channel;
  wire ped_setup_changed;
  wire [`EB_PHASE_W-1:0] ped_setup_channel;
  wire fir_setup_changed;
  wire [`EB_PHASE_W-1:0] fir_setup_channel;

  // offset 22
  wire [`EB_RAW_W-1:0] al_raw;
  wire al_mask;
  wire [`EB_RAW_W-1:0] pb_raw;
  wire pb_mask;

  // offset 24
  wire [`EB_D_W-1:0] ped_d;
  wire ped_mask;
  wire [`EB_RAW_W-1:0] ped_raw;
  wire pb_played;

  // offset 56
  wire [`EB_CORR_W-1:0] corr;
  wire corr_applied;

  // offset 60
  wire [`EB_Y_W-1:0] fir_y;
  wire fir_m5;
  wire [`EB_CORR_W-1:0] fir_s;
  wire fir_t5;
  // the set of y[n] is used by the time estimate of odd slices only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`EB_SET_W-1:0] fir_set;
  /* verilator lint_on UNUSEDSIGNAL */
  wire fir_corrected;

  // offset 76
  wire peak;
  wire peak_mid;
  wire [`EB_Y_W-1:0] peak_y;
  wire sat_now;
  wire sat_next;
  wire sat_pulse;

  // offset 78
  wire [`EB_TIME_T_W-1:0] time_t;
  wire time_ok;
  wire dec_id;
  wire dec_peak;
  wire dec_sat;
  wire dec_satpulse;
  wire dec_mid;

  eb_align #(
      .SLICE(SLICE)
  ) u_align (
      .clk           (clk),
      .rst_n         (rst_n[`EB_RESET_ALIGN]),
      .s_lane_data   (s_lane_data),
      .tag_0         (tag_0),
      .tag_20        (tag_20),
      .tag_22        (tag_22),
      .orbit_length  (orbit_length),
      .clear_flags   (clear_flags),
      .clear_counters(clear_counters),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .cfg_rdata     (align_rdata),
      .al_raw        (al_raw),
      .al_mask       (al_mask),
      .lane_locked   (lane_locked),
      .lane_error    (lane_error),
      .channel_error (channel_error),
      .setup_changed (align_setup_changed),
      .setup_channel (align_setup_channel)
  );

  eb_playback #(
      .SLICE(SLICE)
  ) u_playback (
      .clk            (clk),
      .rst_n          (rst_n[`EB_RESET_PLAYBACK]),
      .tag_20         (tag_20),
      .tag_22         (tag_22),
      .playback_enable(playback_enable),
      .playback_length(playback_length),
      .cfg_write      (cfg_write),
      .cfg_read       (cfg_read),
      .cfg_addr       (cfg_addr),
      .cfg_wdata      (cfg_wdata),
      .cfg_wstrb      (cfg_wstrb),
      .cfg_rdata      (playback_rdata),
      .al_raw         (al_raw),
      .al_mask        (al_mask),
      .pb_raw         (pb_raw),
      .pb_mask        (pb_mask),
      .pb_played      (pb_played)
  );

  eb_ped #(
      .SLICE(SLICE)
  ) u_ped (
      .clk          (clk),
      .rst_n        (rst_n[`EB_RESET_PED]),
      .tag_22       (tag_22),
      .al_raw       (pb_raw),
      .al_mask      (pb_mask),
      .cfg_write    (cfg_write),
      .cfg_read     (cfg_read),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_wstrb    (cfg_wstrb),
      .cfg_rdata    (ped_rdata),
      .ped_d        (ped_d),
      .ped_mask     (ped_mask),
      .ped_raw      (ped_raw),
      .sample_word  (sample_word),
      .setup_changed(ped_setup_changed),
      .setup_channel(ped_setup_channel)
  );

  eb_fir #(
      .SLICE(SLICE)
  ) u_fir (
      .clk          (clk),
      .rst_n        (rst_n[`EB_RESET_FIR]),
      .tag_23       (tag_23),
      .tag_24       (tag_24),
      .tag_53       (tag_53),
      .ped_d        (ped_d),
      .ped_mask     (ped_mask),
      .ped_played   (pb_played),
      .corr         (corr),
      .corr_applied (corr_applied),
      .cfg_write    (cfg_write),
      .cfg_read     (cfg_read),
      .cfg_set_write(cfg_set_write),
      .cfg_set_read (cfg_set_read),
      .cfg_addr     (cfg_addr),
      .cfg_wdata    (cfg_wdata),
      .cfg_wstrb    (cfg_wstrb),
      .cfg_rdata    (fir_rdata),
      .fir_y        (fir_y),
      .fir_m5       (fir_m5),
      .fir_s        (fir_s),
      .fir_t5       (fir_t5),
      .fir_set      (fir_set),
      .fir_corrected(fir_corrected),
      .setup_changed(fir_setup_changed),
      .setup_channel(fir_setup_channel)
  );

  eb_bunch_ped #(
      .SLICE(SLICE)
  ) u_bunch_ped (
      .clk                (clk),
      .rst_n              (rst_n[`EB_RESET_BUNCH]),
      .tag_50             (tag_50),
      .tag_52             (tag_52),
      .tag_60             (tag_60),
      .align_setup_changed(align_setup_changed),
      .align_setup_channel(align_setup_channel),
      .ped_setup_changed  (ped_setup_changed),
      .ped_setup_channel  (ped_setup_channel),
      .fir_setup_changed  (fir_setup_changed),
      .fir_setup_channel  (fir_setup_channel),
      .learn_valid        (learn_valid),
      .learn_slice        (learn_slice),
      .learn_channel      (learn_channel),
      .install_start      (install_start),
      .install_slice      (install_slice),
      .install_channel    (install_channel),
      .install_write      (install_write),
      .install_crossing   (install_crossing),
      .install_value      (install_value),
      .table_req          (table_req),
      .table_write        (table_write),
      .table_slice        (table_slice),
      .table_channel      (table_channel),
      .table_crossing     (table_crossing),
      .table_wdata        (table_wdata),
      .table_wmask        (table_wmask),
      .fir_s              (fir_s),
      .fir_t5             (fir_t5),
      .cfg_write          (cfg_write),
      .cfg_read           (cfg_read),
      .cfg_addr           (cfg_addr),
      .cfg_wdata          (cfg_wdata),
      .cfg_wstrb          (cfg_wstrb),
      .cfg_rdata          (bunch_rdata),
      .corr               (corr),
      .corr_applied       (corr_applied),
      .learn_strobe       (learn_strobe),
      .learn_s            (learn_s),
      .learn_taint        (learn_taint),
      .gate_changed       (gate_changed),
      .install_changed    (install_changed),
      .table_ack          (table_ack),
      .table_rdata        (table_rdata)
  );

  eb_sat #(
      .SLICE(SLICE)
  ) u_sat (
      .clk      (clk),
      .rst_n    (rst_n[`EB_RESET_SAT]),
      .cfg_write(cfg_write),
      .cfg_read (cfg_read),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_wstrb(cfg_wstrb),
      .cfg_rdata(sat_rdata),
      .tag_24   (tag_24),
      .ped_raw  (ped_raw),
      .ped_d    (ped_d),
      .ped_mask (ped_mask),
      .sat_code (sat_code),
      .veto     (veto),
      .sat_now  (sat_now),
      .sat_next (sat_next),
      .sat_pulse(sat_pulse)
  );

  eb_peak #(
      .SLICE(SLICE)
  ) u_peak (
      .clk      (clk),
      .rst_n    (rst_n[`EB_RESET_PEAK]),
      .cfg_write(cfg_write),
      .cfg_read (cfg_read),
      .cfg_addr (cfg_addr),
      .cfg_wdata(cfg_wdata),
      .cfg_wstrb(cfg_wstrb),
      .cfg_rdata(peak_rdata),
      .tag_60   (tag_60),
      .fir_y    (fir_y),
      .fir_m5   (fir_m5),
      .peak     (peak),
      .peak_mid (peak_mid),
      .peak_y   (peak_y)
  );

  eb_decide #(
      .SLICE(SLICE)
  ) u_decide (
      .clk              (clk),
      .rst_n            (rst_n[`EB_RESET_DECIDE]),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (decide_rdata),
      .tag_76           (tag_76),
      .peak             (peak),
      .peak_mid         (peak_mid),
      .peak_y           (peak_y),
      .sat_now          (sat_now),
      .sat_next         (sat_next),
      .sat_pulse        (sat_pulse),
      .decision_table   (decision_table),
      .veto             (veto),
      .dec_id           (dec_id),
      .dec_peak         (dec_peak),
      .dec_sat          (dec_sat),
      .dec_satpulse     (dec_satpulse),
      .dec_mid          (dec_mid),
      .m_link_cand      (m_link_cand),
      .m_link_veto_clear(m_link_veto_clear),
      .s_link_cand      (s_link_cand),
      .s_link_veto_clear(s_link_veto_clear)
  );

  // The time estimate of the partner channels shares the reset of eb_cal.
  generate
    if (SLICE % 2 == 1) begin : g_subtime
      eb_subtime #(
          .SLICE(SLICE)
      ) u_subtime (
          .clk           (clk),
          .rst_n         (rst_n[`EB_RESET_CAL]),
          .tag_60        (tag_60),
          .tag_76        (tag_76),
          .tag_78        (tag_78),
          .fir_y         (fir_y),
          .fir_set       (fir_set),
          .fir_corrected (fir_corrected),
          .link_y        (s_link_y),
          .link_corrected(s_link_corrected),
          .sat_pulse     (sat_pulse),
          .link_satpulse (s_link_satpulse),
          .time_t        (time_t),
          .time_ok       (time_ok)
      );
    end else begin : g_no_subtime
      assign time_t  = {`EB_TIME_T_W{1'b0}};
      assign time_ok = 1'b0;
    end
  endgenerate

  eb_cal #(
      .SLICE(SLICE)
  ) u_cal (
      .clk         (clk),
      .rst_n       (rst_n[`EB_RESET_CAL]),
      .cfg_write   (cfg_write),
      .cfg_read    (cfg_read),
      .cfg_addr    (cfg_addr),
      .cfg_wdata   (cfg_wdata),
      .cfg_wstrb   (cfg_wstrb),
      .cfg_rdata   (cal_rdata),
      .tag_60      (tag_60),
      .tag_78      (tag_78),
      .fir_y       (fir_y),
      .dec_id      (dec_id),
      .dec_peak    (dec_peak),
      .dec_sat     (dec_sat),
      .dec_satpulse(dec_satpulse),
      .dec_mid     (dec_mid),
      .time_t      (time_t),
      .time_ok     (time_ok),
      .result_word (result_word),
      .tower_et    (tower_et)
  );

  eb_spy #(
      .SLICE(SLICE)
  ) u_spy (
      .clk              (clk),
      .rst_n            (rst_n[`EB_RESET_SPY]),
      .tag_22           (tag_22),
      .tag_24           (tag_24),
      .tag_79           (tag_79),
      .sample_word      (sample_word),
      .result_word      (result_word),
      .spy_source       (spy_source),
      .spy_on_accept    (spy_on_accept),
      .spy_on_test_pulse(spy_on_test_pulse),
      .spy_post         (spy_post),
      .spy_trigger      (spy_trigger),
      .spy_arm          (spy_arm),
      .acc_valid        (acc_valid),
      .tp_fire          (tp_fire),
      .cfg_write        (cfg_write),
      .cfg_read         (cfg_read),
      .cfg_addr         (cfg_addr),
      .cfg_wdata        (cfg_wdata),
      .cfg_wstrb        (cfg_wstrb),
      .cfg_rdata        (spy_rdata)
  );

  // read data, one more register, reset with eb_cal
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n[`EB_RESET_CAL]) begin
      cfg_rdata_reg <= 32'd0;
    end else begin
      cfg_rdata_reg <= align_rdata | ped_rdata | fir_rdata | sat_rdata |
                       peak_rdata | decide_rdata | cal_rdata | playback_rdata | spy_rdata |
                       bunch_rdata;
    end
  end

  assign cfg_rdata = cfg_rdata_reg;

  // pair link, every signal from a register of its unit
  assign m_link_y = fir_y;
  assign m_link_corrected = fir_corrected;
  assign m_link_satpulse = sat_pulse;

endmodule
