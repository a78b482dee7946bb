// One word of the channel block for the 15 channels of a slice, as a shadow
// and an active copy per channel. Software writes the shadow over the
// configuration bus with byte strobes, and the owning unit copies one
// channel's shadow to its active copy when a commit passes that channel.
// Bits outside FIELD_MASK are never stored and read back as zero.
`include "eb_defs.vh"

module eb_chan_cfg #(
    parameter        SLICE      = 0,
    parameter [ 3:0] WORD       = 4'd0,
    parameter        WIDTH      = 32,
    parameter [31:0] FIELD_MASK = 32'hFFFF_FFFF,
    parameter [31:0] DEFAULT    = 32'h0000_0000
) (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // bits above the widest field are not stored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [               3:0] cfg_wstrb,
    output wire [              31:0] read_word,
    input  wire                      load,
    input  wire [   `EB_PHASE_W-1:0] load_channel,
    input  wire [   `EB_PHASE_W-1:0] select_channel,
    output wire [         WIDTH-1:0] shadow_value,
    output wire [         WIDTH-1:0] active_value
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam [3:0] SLICE_ID = SLICE;
  localparam [WIDTH-1:0] STORED_MASK = FIELD_MASK[WIDTH-1:0];
  localparam [WIDTH-1:0] RESET_VALUE = DEFAULT[WIDTH-1:0] & STORED_MASK;

  integer i;

  // bus decode
  wire [3:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) &&
      (cfg_channel < CHANNELS) && (cfg_addr[`EB_CFG_WORD] == WORD);

  // byte lanes above the widest field are not stored either
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] byte_enable = {
    {8{cfg_wstrb[3]}}, {8{cfg_wstrb[2]}}, {8{cfg_wstrb[1]}}, {8{cfg_wstrb[0]}}
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WIDTH-1:0] write_enable = byte_enable[WIDTH-1:0] & STORED_MASK;

  reg [WIDTH-1:0] shadow_reg[0:CHANNELS-1];
  reg [WIDTH-1:0] active_reg[0:CHANNELS-1];

  // Every entry decodes its own write and load, so neither needs a read
  // multiplexer in front of the registers.
  always @(posedge clk) begin
    for (i = 0; i < CHANNELS; i = i + 1) begin
      if (!rst_n) begin
        shadow_reg[i] <= RESET_VALUE;
      end else if (cfg_write && cfg_hit && (cfg_channel == i[3:0])) begin
        shadow_reg[i] <= (shadow_reg[i] & ~write_enable) | (cfg_wdata[WIDTH-1:0] & write_enable);
      end
    end
  end

  always @(posedge clk) begin
    for (i = 0; i < CHANNELS; i = i + 1) begin
      if (!rst_n) begin
        active_reg[i] <= RESET_VALUE;
      end else if (load && (load_channel == i[3:0])) begin
        active_reg[i] <= shadow_reg[i];
      end
    end
  end

  assign shadow_value = shadow_reg[select_channel];
  assign active_value = active_reg[select_channel];

  // read data
  generate
    if (WIDTH < 32) begin : g_read_pad
      assign read_word = (cfg_read && cfg_hit) ? {{(32 - WIDTH) {1'b0}}, shadow_reg[cfg_channel]} :
          32'h0000_0000;
    end else begin : g_read
      assign read_word = (cfg_read && cfg_hit) ? shadow_reg[cfg_channel] : 32'h0000_0000;
    end
  endgenerate

endmodule
