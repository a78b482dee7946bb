// Assertions on the ports of eb_fir
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_fir_checker #(
    parameter int SLICE = 0,
    parameter int TAPS  = 5
) (
    input logic                      clk,
    input logic                      unit_rst_n,
    input logic                      ports_open,
    input logic [     `EB_TAG_W-1:0] tag_23,
    // the checker looks at the phase, index, commit, sync, valid and set fields
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [     `EB_TAG_W-1:0] tag_24,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                      cfg_write,
    input logic                      cfg_read,
    input logic                      cfg_set_write,
    input logic                      cfg_set_read,
    input logic [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // only the coefficient fields of the data are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [              31:0] cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [               3:0] cfg_wstrb,
    input logic [              31:0] cfg_rdata,
    // tap registers, a0 on the newest sample
    input logic [    `EB_COEF_W-1:0] applied_a0,
    input logic [    `EB_COEF_W-1:0] applied_a1,
    input logic [    `EB_COEF_W-1:0] applied_a2,
    input logic [    `EB_COEF_W-1:0] applied_a3,
    input logic [    `EB_COEF_W-1:0] applied_a4,
    input logic [       `EB_Y_W-1:0] fir_y,
    input logic                      fir_m5,
    input logic [    `EB_CORR_W-1:0] fir_s,
    input logic                      fir_t5,
    input logic                      setup_changed,
    input logic [   `EB_PHASE_W-1:0] setup_channel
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

  // the tag chain only ever shows phases 0 to 14 in a valid tag
  a_phase_in_range :
  assert property (@(posedge clk) tag_24[`EB_TAG_VALID] |-> (tag_24[`EB_TAG_PHASE] < `EB_PHASES))
  else $error("eb_fir: valid tag with phase %0d", tag_24[`EB_TAG_PHASE]);

  // Phases follow each other, except that the first BCR after reset may
  // restart the crossing at phase 0 from any phase.
  logic [`EB_PHASE_W-1:0] phase_previous;
  logic                   valid_previous;

  always_ff @(posedge clk) begin
    phase_previous <= tag_24[`EB_TAG_PHASE];
    valid_previous <= rst_n && tag_24[`EB_TAG_VALID];
  end

  wire [`EB_PHASE_W-1:0] phase_following =
      (phase_previous == `EB_PHASES - 1) ? '0 : phase_previous + 1'b1;

  a_phase_steps :
  assert property (@(posedge clk)
    (tag_24[`EB_TAG_VALID] && valid_previous) |->
      (tag_24[`EB_TAG_PHASE] == phase_following || tag_24[`EB_TAG_PHASE] == '0))
  else $error("eb_fir: phase %0d after %0d", tag_24[`EB_TAG_PHASE], phase_previous);

  a_rdata_quiet :
  assert property (@(posedge clk) !$past(cfg_read || cfg_set_read) |-> (cfg_rdata == 32'd0))
  else $error("eb_fir: read data %08h without a read", cfg_rdata);

  // the register block never raises the set strobes with the channel strobes
  a_set_strobes_alone :
  assert property (@(posedge clk) !((cfg_set_write || cfg_set_read) && (cfg_write || cfg_read)))
  else $error("eb_fir: set and channel strobes in one cycle");

  // the preselection relies on tag_23 being the coming tag_24
  a_tag_23_leads :
  assert property (@(posedge clk) $past(rst_n) |-> (tag_24 == $past(tag_23)))
  else $error("eb_fir: tag_24 is not the tag_23 of the cycle before");

  a_outputs_known :
  assert property (@(posedge clk) !$isunknown(
      {fir_y, fir_m5, fir_s, fir_t5, setup_changed, setup_channel, cfg_rdata}
  ))
  else $error("eb_fir: unknown output");

  // a setup report follows a commit tag of its own channel by one cycle
  a_setup_after_commit :
  assert property (@(posedge clk) setup_changed |-> ($past(
      tag_24[`EB_TAG_VALID] && tag_24[`EB_TAG_COMMIT]
  ) && setup_channel == $past(
      tag_24[`EB_TAG_PHASE]
  )))
  else $error("eb_fir: setup report of channel %0d without its commit", setup_channel);

  // Coefficients that y[n] must use: the active values (the shadow values in
  // the commit cycle) of the set of crossing n, whose tag came two crossings
  // before the sample d[n+2]. We keep our own shadow and active images of the
  // four sets from the configuration bus and the commits.
  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam int SETS = `EB_SETS;
  localparam int COEF_W = `EB_COEF_W;
  localparam int COEFS_W = TAPS * COEF_W;
  localparam int INDEX_W = 12;
  localparam logic [COEFS_W-1:0] SET_DEFAULT = COEFS_W'(1) << (2 * COEF_W);

  wire [COEFS_W-1:0] applied = {applied_a4, applied_a3, applied_a2, applied_a1, applied_a0};

  logic [COEFS_W-1:0] shadow_image[CHANNELS][SETS];
  logic [COEFS_W-1:0] active_image[CHANNELS][SETS];

  wire [3:0] cfg_slice = cfg_addr[`EB_CFG_SLICE];
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire [3:0] cfg_word = cfg_addr[`EB_CFG_WORD];
  wire [1:0] cfg_set = cfg_addr[`EB_SET_WORD_SET];
  wire [1:0] cfg_field = cfg_addr[`EB_SET_WORD_FIELD];
  wire cfg_ours = cfg_slice == 4'(SLICE) && cfg_channel < 4'(CHANNELS);
  wire channel_coef_write = cfg_write && cfg_ours && cfg_word >= `EB_WORD_COEF01 &&
      cfg_word <= `EB_WORD_COEF4;
  wire set_coef_write = cfg_set_write && cfg_ours && cfg_set != 2'd0 && cfg_field != 2'd3;
  wire [1:0] write_set = channel_coef_write ? 2'd0 : cfg_set;
  wire [1:0] write_field = channel_coef_write ? 2'(cfg_word - `EB_WORD_COEF01) : cfg_field;

  wire [3:0] channel = tag_24[`EB_TAG_PHASE];
  wire channel_valid = tag_24[`EB_TAG_VALID] && channel < 4'(CHANNELS);
  wire commit = channel_valid && tag_24[`EB_TAG_COMMIT];

  // a write lands in the low field and, except in COEF4, the high field
  function automatic logic [COEFS_W-1:0] written(logic [COEFS_W-1:0] old, logic [1:0] field,
                                                 logic [COEF_W-1:0] low_data,
                                                 logic [COEF_W-1:0] high_data, logic [3:0] strobes);
    logic [COEFS_W-1:0] image;
    logic [COEF_W-1:0] low;
    logic [COEF_W-1:0] high;
    int low_lsb;
    image = old;
    low_lsb = 2 * COEF_W * int'(field);
    low = image[low_lsb+:COEF_W];
    if (strobes[0]) low[7:0] = low_data[7:0];
    if (strobes[1]) low[COEF_W-1:8] = low_data[COEF_W-1:8];
    image[low_lsb+:COEF_W] = low;
    if (field != 2'd2) begin
      high = image[low_lsb+COEF_W+:COEF_W];
      if (strobes[2]) high[7:0] = high_data[7:0];
      if (strobes[3]) high[COEF_W-1:8] = high_data[COEF_W-1:8];
      image[low_lsb+COEF_W+:COEF_W] = high;
    end
    return image;
  endfunction

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int c = 0; c < CHANNELS; c++)
      for (int k = 0; k < SETS; k++) begin
        shadow_image[c][k] <= SET_DEFAULT;
        active_image[c][k] <= SET_DEFAULT;
      end
    end else begin
      if (commit)
        for (int k = 0; k < SETS; k++) active_image[channel][k] <= shadow_image[channel][k];
      if (channel_coef_write || set_coef_write)
        shadow_image[cfg_channel][write_set] <= written(
            shadow_image[cfg_channel][write_set],
            write_field,
            cfg_wdata[COEF_W-1:0],
            cfg_wdata[16+:COEF_W],
            cfg_wstrb
        );
    end
  end

  // the last two tags of every channel, newest first
  logic history_present[CHANNELS][2];
  logic [INDEX_W-1:0] history_index[CHANNELS][2];
  logic [1:0] history_set[CHANNELS][2];
  logic history_sync[CHANNELS][2];

  wire [INDEX_W-1:0] index = tag_24[`EB_TAG_INDEX];
  wire [INDEX_W-1:0] centre_index = index - INDEX_W'(2);

  // Only a centre tag made after synchronization is checked. The first BCR
  // after reset moves the phase, and across it the tag two crossings back of
  // a channel is not the tag 30 cycles back.
  wire centre_known = channel_valid && history_present[channel][1] &&
      history_index[channel][1] == centre_index && history_sync[channel][1];
  wire [1:0] centre_set = history_set[channel][1];
  wire [COEFS_W-1:0] centre_coefficients =
      commit ? shadow_image[channel][centre_set] : active_image[channel][centre_set];

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      for (int c = 0; c < CHANNELS; c++)
      for (int age = 0; age < 2; age++) history_present[c][age] <= 1'b0;
    end else if (channel_valid) begin
      history_present[channel][1] <= history_present[channel][0];
      history_index[channel][1]   <= history_index[channel][0];
      history_set[channel][1]     <= history_set[channel][0];
      history_sync[channel][1]    <= history_sync[channel][0];
      history_present[channel][0] <= 1'b1;
      history_index[channel][0]   <= index;
      history_set[channel][0]     <= tag_24[`EB_TAG_SET];
      history_sync[channel][0]    <= tag_24[`EB_TAG_SYNC];
    end
  end

  logic               check_due;
  logic [COEFS_W-1:0] expected_coefficients;
  logic [        3:0] expected_channel;
  logic [        1:0] expected_set;

  always_ff @(posedge clk) begin
    check_due             <= rst_n && centre_known;
    expected_coefficients <= centre_coefficients;
    expected_channel      <= channel;
    expected_set          <= centre_set;
  end

  // The action block runs after this edge has updated the registers, so the
  // message shows sampled values. The formatter would break the call apart.
  // verilog_format: off
  a_centre_set_coefficients :
  assert property (@(posedge clk) check_due |-> (applied == expected_coefficients))
  else $error("eb_fir: channel %0d applies coefficients %013h, set %0d holds %013h",
              $sampled(expected_channel), $sampled(applied), $sampled(expected_set),
              $sampled(expected_coefficients));
  // verilog_format: on

  c_centre_set_commit :
  cover property (@(posedge clk) commit && centre_known && centre_set != 2'd0);

endmodule

bind eb_fir eb_fir_checker #(
    .SLICE(SLICE),
    .TAPS (TAPS)
) u_fir_checker (
    .clk(clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .tag_23(tag_23),
    .tag_24(tag_24),
    .cfg_write(cfg_write),
    .cfg_read(cfg_read),
    .cfg_set_write(cfg_set_write),
    .cfg_set_read(cfg_set_read),
    .cfg_addr(cfg_addr),
    .cfg_wdata(cfg_wdata),
    .cfg_wstrb(cfg_wstrb),
    .cfg_rdata(cfg_rdata),
    .applied_a0(tap_coef_reg[0]),
    .applied_a1(tap_coef_reg[1]),
    .applied_a2(tap_coef_reg[2]),
    .applied_a3(tap_coef_reg[3]),
    .applied_a4(tap_coef_reg[4]),
    .fir_y(fir_y),
    .fir_m5(fir_m5),
    .fir_s(fir_s),
    .fir_t5(fir_t5),
    .setup_changed(setup_changed),
    .setup_channel(setup_channel)
);
