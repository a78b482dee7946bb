// The slices of the block and the few registers and gates they share. Table
// requests from eb_regs pass one register on their way in, and slice 2p drives
// the pair link of slice 2p+1. On the way out we OR the configuration read
// data, the learning samples, the setup reports and the table answers over the
// slices, because only the addressed slice drives them, and register the read
// data and the table answer. Those registers hang on the reset branch of
// eb_regs, whose read path and table port they belong to.
`include "eb_defs.vh"

module eb_slice_array #(
    parameter NUM_SLICES = 16
) (
    input  wire                                   clk,
    input  wire [NUM_SLICES*`EB_SLICE_RESETS-1:0] slice_rst_n,
    input  wire                                   regs_rst_n,
    input  wire [      NUM_SLICES*`EB_LANE_W-1:0] s_lane_data,
    input  wire [                  `EB_TAG_W-1:0] tag_0,
    input  wire [                  `EB_TAG_W-1:0] tag_20,
    input  wire [                  `EB_TAG_W-1:0] tag_22,
    input  wire [                  `EB_TAG_W-1:0] tag_23,
    input  wire [                  `EB_TAG_W-1:0] tag_24,
    input  wire [                  `EB_TAG_W-1:0] tag_50,
    input  wire [                  `EB_TAG_W-1:0] tag_52,
    input  wire [                  `EB_TAG_W-1:0] tag_53,
    input  wire [                  `EB_TAG_W-1:0] tag_60,
    input  wire [                  `EB_TAG_W-1:0] tag_76,
    input  wire [                  `EB_TAG_W-1:0] tag_78,
    input  wire [                  `EB_TAG_W-1:0] tag_79,
    input  wire [             `EB_CROSSING_W-1:0] orbit_length,
    input  wire                                   clear_flags,
    input  wire                                   clear_counters,
    input  wire [                  `EB_RAW_W-1:0] sat_code,
    input  wire [                 `EB_VETO_W-1:0] veto,
    input  wire [                `EB_TABLE_W-1:0] decision_table,
    input  wire                                   spy_source,
    input  wire                                   spy_on_accept,
    input  wire                                   spy_on_test_pulse,
    input  wire [                            7:0] spy_post,
    input  wire                                   playback_enable,
    input  wire [                            4:0] playback_length,
    input  wire                                   spy_trigger,
    input  wire                                   spy_arm,
    input  wire                                   acc_valid,
    input  wire                                   tp_fire,
    input  wire                                   cfg_write,
    input  wire                                   cfg_read,
    input  wire                                   cfg_set_write,
    input  wire                                   cfg_set_read,
    input  wire [             `EB_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [                           31:0] cfg_wdata,
    input  wire [                            3:0] cfg_wstrb,
    output wire [                           31:0] cfg_rdata,
    input  wire                                   learn_valid,
    input  wire [                            3:0] learn_slice,
    input  wire [                `EB_PHASE_W-1:0] learn_channel,
    input  wire                                   install_start,
    input  wire [                            3:0] install_slice,
    input  wire [                `EB_PHASE_W-1:0] install_channel,
    input  wire                                   install_write,
    input  wire [             `EB_CROSSING_W-1:0] install_crossing,
    input  wire [                 `EB_CORR_W-1:0] install_value,
    output wire                                   learn_strobe,
    output wire [                 `EB_CORR_W-1:0] learn_s,
    output wire                                   learn_taint,
    output wire                                   gate_changed,
    output wire                                   install_changed,
    input  wire                                   table_req,
    input  wire                                   table_write,
    input  wire [                            3:0] table_slice,
    input  wire [                `EB_PHASE_W-1:0] table_channel,
    input  wire [             `EB_CROSSING_W-1:0] table_crossing,
    input  wire [                 `EB_CORR_W-1:0] table_wdata,
    input  wire [                 `EB_CORR_W-1:0] table_wmask,
    output wire                                   table_ack,
    output wire [                 `EB_CORR_W-1:0] table_rdata,
    output wire [      NUM_SLICES*`EB_LANE_W-1:0] sample_word,
    output wire [      NUM_SLICES*`EB_LANE_W-1:0] result_word,
    output wire [        NUM_SLICES*`EB_ET_W-1:0] tower_et,
    output wire                                   all_lanes_locked,
    output wire                                   any_lane_error,
    output wire                                   any_channel_error
);

  // table request, one register stage
  reg table_req_reg;
  reg table_write_reg;
  reg [3:0] table_slice_reg;
  reg [`EB_PHASE_W-1:0] table_channel_reg;
  reg [`EB_CROSSING_W-1:0] table_crossing_reg;
  reg [`EB_CORR_W-1:0] table_wdata_reg;
  reg [`EB_CORR_W-1:0] table_wmask_reg;

  always @(posedge clk) begin
    if (!regs_rst_n) begin
      table_req_reg <= 1'b0;
    end else begin
      table_req_reg <= table_req;
    end
  end

  always @(posedge clk) begin
    table_write_reg <= table_write;
    table_slice_reg <= table_slice;
    table_channel_reg <= table_channel;
    table_crossing_reg <= table_crossing;
    table_wdata_reg <= table_wdata;
    table_wmask_reg <= table_wmask;
  end

  // slice outputs, slice 0 in the low bits
  wire [NUM_SLICES*32-1:0] slice_rdata;
  wire [NUM_SLICES-1:0] slice_learn_strobe;
  wire [NUM_SLICES*`EB_CORR_W-1:0] slice_learn_s;
  wire [NUM_SLICES-1:0] slice_learn_taint;
  wire [NUM_SLICES-1:0] slice_gate_changed;
  wire [NUM_SLICES-1:0] slice_install_changed;
  wire [NUM_SLICES-1:0] slice_table_ack;
  wire [NUM_SLICES*`EB_CORR_W-1:0] slice_table_rdata;
  wire [NUM_SLICES-1:0] lane_locked;
  wire [NUM_SLICES-1:0] lane_error;
  wire [NUM_SLICES-1:0] channel_error;

  // pair links, one per pair of slices
  wire [NUM_SLICES/2*`EB_Y_W-1:0] link_y;
  wire [NUM_SLICES/2-1:0] link_corrected;
  wire [NUM_SLICES/2-1:0] link_satpulse;
  wire [NUM_SLICES/2-1:0] link_cand;
  wire [NUM_SLICES/2-1:0] link_veto_clear;

  genvar s;
  generate
    for (s = 0; s < NUM_SLICES; s = s + 1) begin : gen_slice
      // the link outputs of an odd slice are left open
      /* verilator lint_off UNUSEDSIGNAL */
      wire [`EB_Y_W-1:0] m_link_y;
      wire m_link_corrected;
      wire m_link_satpulse;
      wire m_link_cand;
      wire m_link_veto_clear;
      /* verilator lint_on UNUSEDSIGNAL */
      wire [`EB_Y_W-1:0] s_link_y;
      wire s_link_corrected;
      wire s_link_satpulse;
      wire s_link_cand;
      wire s_link_veto_clear;

      if (s % 2 == 0) begin : g_primary
        assign link_y[s/2*`EB_Y_W+:`EB_Y_W] = m_link_y;
        assign link_corrected[s/2] = m_link_corrected;
        assign link_satpulse[s/2] = m_link_satpulse;
        assign link_cand[s/2] = m_link_cand;
        assign link_veto_clear[s/2] = m_link_veto_clear;
        assign s_link_y = {`EB_Y_W{1'b0}};
        assign s_link_corrected = 1'b0;
        assign s_link_satpulse = 1'b0;
        assign s_link_cand = 1'b0;
        assign s_link_veto_clear = 1'b0;
      end else begin : g_partner
        assign s_link_y = link_y[s/2*`EB_Y_W+:`EB_Y_W];
        assign s_link_corrected = link_corrected[s/2];
        assign s_link_satpulse = link_satpulse[s/2];
        assign s_link_cand = link_cand[s/2];
        assign s_link_veto_clear = link_veto_clear[s/2];
      end

      eb_slice #(
          .SLICE(s)
      ) u_slice (
          .clk              (clk),
          .rst_n            (slice_rst_n[s*`EB_SLICE_RESETS+:`EB_SLICE_RESETS]),
          .s_lane_data      (s_lane_data[s*`EB_LANE_W+:`EB_LANE_W]),
          .tag_0            (tag_0),
          .tag_20           (tag_20),
          .tag_22           (tag_22),
          .tag_23           (tag_23),
          .tag_24           (tag_24),
          .tag_50           (tag_50),
          .tag_52           (tag_52),
          .tag_53           (tag_53),
          .tag_60           (tag_60),
          .tag_76           (tag_76),
          .tag_78           (tag_78),
          .tag_79           (tag_79),
          .orbit_length     (orbit_length),
          .clear_flags      (clear_flags),
          .clear_counters   (clear_counters),
          .sat_code         (sat_code),
          .veto             (veto),
          .decision_table   (decision_table),
          .spy_source       (spy_source),
          .spy_on_accept    (spy_on_accept),
          .spy_on_test_pulse(spy_on_test_pulse),
          .spy_post         (spy_post),
          .playback_enable  (playback_enable),
          .playback_length  (playback_length),
          .spy_trigger      (spy_trigger),
          .spy_arm          (spy_arm),
          .acc_valid        (acc_valid),
          .tp_fire          (tp_fire),
          .cfg_write        (cfg_write),
          .cfg_read         (cfg_read),
          .cfg_set_write    (cfg_set_write),
          .cfg_set_read     (cfg_set_read),
          .cfg_addr         (cfg_addr),
          .cfg_wdata        (cfg_wdata),
          .cfg_wstrb        (cfg_wstrb),
          .cfg_rdata        (slice_rdata[s*32+:32]),
          .learn_valid      (learn_valid),
          .learn_slice      (learn_slice),
          .learn_channel    (learn_channel),
          .install_start    (install_start),
          .install_slice    (install_slice),
          .install_channel  (install_channel),
          .install_write    (install_write),
          .install_crossing (install_crossing),
          .install_value    (install_value),
          .table_req        (table_req_reg),
          .table_write      (table_write_reg),
          .table_slice      (table_slice_reg),
          .table_channel    (table_channel_reg),
          .table_crossing   (table_crossing_reg),
          .table_wdata      (table_wdata_reg),
          .table_wmask      (table_wmask_reg),
          .learn_strobe     (slice_learn_strobe[s]),
          .learn_s          (slice_learn_s[s*`EB_CORR_W+:`EB_CORR_W]),
          .learn_taint      (slice_learn_taint[s]),
          .gate_changed     (slice_gate_changed[s]),
          .install_changed  (slice_install_changed[s]),
          .table_ack        (slice_table_ack[s]),
          .table_rdata      (slice_table_rdata[s*`EB_CORR_W+:`EB_CORR_W]),
          .sample_word      (sample_word[s*`EB_LANE_W+:`EB_LANE_W]),
          .result_word      (result_word[s*`EB_LANE_W+:`EB_LANE_W]),
          .tower_et         (tower_et[s*`EB_ET_W+:`EB_ET_W]),
          .lane_locked      (lane_locked[s]),
          .lane_error       (lane_error[s]),
          .channel_error    (channel_error[s]),
          .m_link_y         (m_link_y),
          .m_link_corrected (m_link_corrected),
          .m_link_satpulse  (m_link_satpulse),
          .m_link_cand      (m_link_cand),
          .m_link_veto_clear(m_link_veto_clear),
          .s_link_y         (s_link_y),
          .s_link_corrected (s_link_corrected),
          .s_link_satpulse  (s_link_satpulse),
          .s_link_cand      (s_link_cand),
          .s_link_veto_clear(s_link_veto_clear)
      );
    end
  endgenerate

  // lane status
  assign all_lanes_locked = &lane_locked;
  assign any_lane_error = |lane_error;
  assign any_channel_error = |channel_error;

  // slice read data, third register of the read path
  reg [31:0] slice_rdata_any;
  reg [31:0] cfg_rdata_reg;
  integer slice;

  always @(*) begin
    slice_rdata_any = 32'd0;
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin
      slice_rdata_any = slice_rdata_any | slice_rdata[slice*32+:32];
    end
  end

  always @(posedge clk) begin
    if (!regs_rst_n) begin
      cfg_rdata_reg <= 32'd0;
    end else begin
      cfg_rdata_reg <= slice_rdata_any;
    end
  end

  assign cfg_rdata = cfg_rdata_reg;

  // Learning samples and setup reports are zero outside the one slice
  // concerned. The engine registers the OR.
  reg [`EB_CORR_W-1:0] learn_s_any;
  reg [`EB_CORR_W-1:0] table_rdata_any;

  always @(*) begin
    learn_s_any = {`EB_CORR_W{1'b0}};
    table_rdata_any = {`EB_CORR_W{1'b0}};
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin
      learn_s_any = learn_s_any | slice_learn_s[slice*`EB_CORR_W+:`EB_CORR_W];
      table_rdata_any = table_rdata_any | slice_table_rdata[slice*`EB_CORR_W+:`EB_CORR_W];
    end
  end

  assign learn_strobe = |slice_learn_strobe;
  assign learn_s = learn_s_any;
  assign learn_taint = |slice_learn_taint;
  assign gate_changed = |slice_gate_changed;
  assign install_changed = |slice_install_changed;

  // table answer
  reg table_ack_reg;
  reg [`EB_CORR_W-1:0] table_rdata_reg;

  always @(posedge clk) begin
    if (!regs_rst_n) begin
      table_ack_reg   <= 1'b0;
      table_rdata_reg <= {`EB_CORR_W{1'b0}};
    end else begin
      table_ack_reg   <= |slice_table_ack;
      table_rdata_reg <= table_rdata_any;
    end
  end

  assign table_ack   = table_ack_reg;
  assign table_rdata = table_rdata_reg;

endmodule
