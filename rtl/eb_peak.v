// Three-point peak finder and identification mask for the 15 channels of a
// slice. When y[n+1] of a channel arrives, the channel's history holds y[n],
// the flag y[n] > y[n-1] and the masks m5[n-1] and m5[n], so peak[n] and
// mid[n] take one comparison and leave one cycle later. The comparison also
// gives the rising flag of y[n+1] that is stored for the next crossing.
`include "eb_defs.vh"

module eb_peak #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    output wire [              31:0] cfg_rdata,
    // only the phase, commit and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_60,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [       `EB_Y_W-1:0] fir_y,
    input  wire                      fir_m5,
    output wire                      peak,
    output wire                      peak_mid,
    output wire [       `EB_Y_W-1:0] peak_y
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam Y_W = `EB_Y_W;

  integer i;

  wire [`EB_PHASE_W-1:0] channel = tag_60[`EB_TAG_PHASE];
  wire tag_valid = tag_60[`EB_TAG_VALID];
  wire commit = tag_valid && tag_60[`EB_TAG_COMMIT];

  // peak threshold, word 8
  wire [31:0] threshold_read;
  wire [Y_W-1:0] threshold_shadow;
  wire [Y_W-1:0] threshold_active;

  eb_chan_cfg #(
      .SLICE     (SLICE),
      .WORD      (`EB_WORD_PEAK_THR),
      .WIDTH     (Y_W),
      .FIELD_MASK(32'h0000_FFFF),
      .DEFAULT   (32'h0000_0000)
  ) u_threshold (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg_write     (cfg_write),
      .cfg_read      (cfg_read),
      .cfg_addr      (cfg_addr),
      .cfg_wdata     (cfg_wdata),
      .cfg_wstrb     (cfg_wstrb),
      .read_word     (threshold_read),
      .load          (commit),
      .load_channel  (channel),
      .select_channel(channel),
      .shadow_value  (threshold_shadow),
      .active_value  (threshold_active)
  );

  // The new threshold already applies to peak[B-1], which is decided in the
  // cycle that loads it, so that cycle reads the shadow copy.
  wire [Y_W-1:0] threshold = commit ? threshold_shadow : threshold_active;

  // channel history
  reg [Y_W-1:0] last_y_reg[0:CHANNELS-1];
  reg last_rising_reg[0:CHANNELS-1];
  reg last_m5_reg[0:CHANNELS-1];
  reg previous_m5_reg[0:CHANNELS-1];

  wire [Y_W-1:0] last_y = last_y_reg[channel];
  wire last_rising = last_rising_reg[channel];
  wire last_m5 = last_m5_reg[channel];
  wire previous_m5 = previous_m5_reg[channel];

  // peak test of the previous crossing
  wire not_below_next = last_y >= fir_y;
  wire peak_found = last_rising && not_below_next && (last_y >= threshold);
  wire mid_found = previous_m5 || last_m5 || fir_m5;

  // Only tags made after reset write the history, so crossings before reset
  // keep counting as zero.
  always @(posedge clk) begin
    if (!rst_n) begin
      for (i = 0; i < CHANNELS; i = i + 1) begin
        last_y_reg[i] <= {Y_W{1'b0}};
        last_rising_reg[i] <= 1'b0;
        last_m5_reg[i] <= 1'b0;
        previous_m5_reg[i] <= 1'b0;
      end
    end else if (tag_valid) begin
      last_y_reg[channel] <= fir_y;
      last_rising_reg[channel] <= !not_below_next;
      last_m5_reg[channel] <= fir_m5;
      previous_m5_reg[channel] <= last_m5;
    end
  end

  // outputs
  reg peak_reg;
  reg peak_mid_reg;
  reg [Y_W-1:0] peak_y_reg;
  reg [31:0] cfg_rdata_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      peak_reg <= 1'b0;
      peak_mid_reg <= 1'b0;
      cfg_rdata_reg <= 32'h0000_0000;
    end else begin
      peak_reg <= peak_found;
      peak_mid_reg <= mid_found;
      cfg_rdata_reg <= threshold_read;
    end
  end

  always @(posedge clk) begin
    peak_y_reg <= last_y;
  end

  assign peak = peak_reg;
  assign peak_mid = peak_mid_reg;
  assign peak_y = peak_y_reg;
  assign cfg_rdata = cfg_rdata_reg;

endmodule
