// Global shadow registers. Units keep the active copies and load them from
// these wires at a commit, so the register file only stores and reads back.
`include "eb_defs.vh"

module eb_regs_shadow #(
    parameter NUM_SLICES = 16
) (
    input wire clk,
    input wire rst_n,

    input  wire        wr_global,
    input  wire [ 5:0] wr_word,
    input  wire [31:0] wr_req_data,
    input  wire [ 3:0] wr_req_strb,
    input  wire [ 5:0] rd_word,
    output wire [31:0] rd_value,

    output wire [  `EB_CROSSING_W-1:0] orbit_length,
    output wire [      `EB_VETO_W-1:0] veto,
    output wire [       `EB_RAW_W-1:0] sat_code,
    output wire [     `EB_TABLE_W-1:0] decision_table,
    output wire [    `EB_WINDOW_W-1:0] ro_window,
    output wire [    `EB_WINDOW_W-1:0] ro_pre,
    output wire [`EB_RO_LATENCY_W-1:0] ro_latency,
    output wire                        ro_zs,
    output wire                        ro_compress,
    output wire [                15:0] busy_level,
    output wire [                 4:0] busy_queue,
    output wire [  `EB_CROSSING_W-1:0] tp_crossing,
    output wire [                 7:0] tp_delay,
    output wire [                15:0] tp_count,
    output wire [                15:0] tp_spacing,
    output wire [        `EB_ET_W-1:0] rate_threshold,
    output wire [                15:0] rate_gate,
    output wire                        spy_source,
    output wire                        spy_on_accept,
    output wire                        spy_on_test_pulse,
    output wire [                 7:0] spy_post,
    output wire                        playback_enable,
    output wire [                 4:0] playback_length,
    output wire [    `EB_LIMITS_W-1:0] set_limits,
    output wire                        input_mode,
    output wire [  `EB_SEED_THR_W-1:0] seed_threshold
);

  localparam integer BUSY_LEVEL_BEATS = 384 * NUM_SLICES;

  localparam [15:0] BUSY_LEVEL_DEFAULT = BUSY_LEVEL_BEATS[15:0];
  localparam [4:0] BUSY_QUEUE_DEFAULT = 5'd12;
  localparam [7:0] SPY_POST_DEFAULT = 8'd16;
  localparam [`EB_ET_W-1:0] RATE_THRESHOLD_DEFAULT = 1;
  localparam [15:0] RATE_GATE_DEFAULT = 16'd1;

  // register words (address bits 7:2)
  localparam [5:0] WORD_ORBIT_LENGTH = 6'd16;
  localparam [5:0] WORD_VETO = 6'd17;
  localparam [5:0] WORD_SAT_CODE = 6'd18;
  localparam [5:0] WORD_DECISION_TABLE = 6'd19;
  localparam [5:0] WORD_READOUT_CONFIG = 6'd20;
  localparam [5:0] WORD_BUSY_CONFIG = 6'd21;
  localparam [5:0] WORD_TP_CONFIG = 6'd22;
  localparam [5:0] WORD_TP_REPEAT = 6'd23;
  localparam [5:0] WORD_RATE_CONFIG = 6'd24;
  localparam [5:0] WORD_SPY_CONFIG = 6'd25;
  localparam [5:0] WORD_PLAYBACK_CONFIG = 6'd26;
  localparam [5:0] WORD_SET_LIMITS = 6'd34;
  localparam [5:0] WORD_INPUT_MODE = 6'd35;
  localparam [5:0] WORD_SEED_THRESHOLD = 6'd36;

  `include "eb_merge_bytes.vh"

  // global shadow registers
  reg [`EB_CROSSING_W-1:0] orbit_length_reg;
  reg [`EB_VETO_W-1:0] veto_reg;
  reg [`EB_RAW_W-1:0] sat_code_reg;
  reg [`EB_TABLE_W-1:0] decision_table_reg;
  reg [`EB_WINDOW_W-1:0] ro_window_reg;
  reg [`EB_WINDOW_W-1:0] ro_pre_reg;
  reg [`EB_RO_LATENCY_W-1:0] ro_latency_reg;
  reg ro_zs_reg;
  reg ro_compress_reg;
  reg [15:0] busy_level_reg;
  reg [4:0] busy_queue_reg;
  reg [`EB_CROSSING_W-1:0] tp_crossing_reg;
  reg [7:0] tp_delay_reg;
  reg [15:0] tp_count_reg;
  reg [15:0] tp_spacing_reg;
  reg [`EB_ET_W-1:0] rate_threshold_reg;
  reg [15:0] rate_gate_reg;
  reg spy_source_reg;
  reg spy_on_accept_reg;
  reg spy_on_test_pulse_reg;
  reg [7:0] spy_post_reg;
  reg playback_enable_reg;
  reg [4:0] playback_length_reg;
  reg [`EB_LIMITS_W-1:0] set_limits_reg;
  reg input_mode_reg;
  reg [`EB_SEED_THR_W-1:0] seed_threshold_reg;

  // register images as read
  wire [31:0] orbit_length_word = {20'd0, orbit_length_reg};
  wire [31:0] veto_word = {28'd0, veto_reg};
  wire [31:0] sat_code_word = {18'd0, sat_code_reg};
  wire [31:0] readout_config_word = {
    14'd0, ro_compress_reg, ro_zs_reg, 1'b0, ro_latency_reg, 1'b0, ro_pre_reg, 1'b0, ro_window_reg
  };
  wire [31:0] busy_config_word = {11'd0, busy_queue_reg, busy_level_reg};
  wire [31:0] tp_config_word = {8'd0, tp_delay_reg, 4'd0, tp_crossing_reg};
  wire [31:0] tp_repeat_word = {tp_spacing_reg, tp_count_reg};
  wire [31:0] rate_config_word = {rate_gate_reg, 6'd0, rate_threshold_reg};
  wire [31:0] spy_config_word = {
    16'd0, spy_post_reg, 5'd0, spy_on_test_pulse_reg, spy_on_accept_reg, spy_source_reg
  };
  wire [31:0] playback_config_word = {19'd0, playback_length_reg, 7'd0, playback_enable_reg};
  wire [31:0] set_limits_word = {8'd0, set_limits_reg};
  wire [31:0] input_mode_word = {31'd0, input_mode_reg};
  wire [31:0] seed_threshold_word = {20'd0, seed_threshold_reg};

  // Bits that are not fields are never stored, so each merge is cut back to
  // the fields of its register.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] orbit_length_merged = merge_bytes(orbit_length_word, wr_req_data, wr_req_strb);
  wire [31:0] veto_merged = merge_bytes(veto_word, wr_req_data, wr_req_strb);
  wire [31:0] sat_code_merged = merge_bytes(sat_code_word, wr_req_data, wr_req_strb);
  wire [31:0] readout_config_merged = merge_bytes(readout_config_word, wr_req_data, wr_req_strb);
  wire [31:0] busy_config_merged = merge_bytes(busy_config_word, wr_req_data, wr_req_strb);
  wire [31:0] tp_config_merged = merge_bytes(tp_config_word, wr_req_data, wr_req_strb);
  wire [31:0] rate_config_merged = merge_bytes(rate_config_word, wr_req_data, wr_req_strb);
  wire [31:0] spy_config_merged = merge_bytes(spy_config_word, wr_req_data, wr_req_strb);
  wire [31:0] playback_config_merged = merge_bytes(playback_config_word, wr_req_data, wr_req_strb);
  wire [31:0] set_limits_merged = merge_bytes(set_limits_word, wr_req_data, wr_req_strb);
  wire [31:0] input_mode_merged = merge_bytes(input_mode_word, wr_req_data, wr_req_strb);
  wire [31:0] seed_threshold_merged = merge_bytes(seed_threshold_word, wr_req_data, wr_req_strb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] decision_table_merged = merge_bytes(decision_table_reg, wr_req_data, wr_req_strb);
  wire [31:0] tp_repeat_merged = merge_bytes(tp_repeat_word, wr_req_data, wr_req_strb);

  always @(posedge clk) begin
    if (!rst_n) begin
      orbit_length_reg      <= `EB_ORBIT_LENGTH_DEFAULT;
      veto_reg              <= `EB_VETO_DEFAULT;
      sat_code_reg          <= `EB_SAT_CODE_DEFAULT;
      decision_table_reg    <= `EB_TABLE_DEFAULT;
      ro_window_reg         <= `EB_WINDOW_DEFAULT;
      ro_pre_reg            <= `EB_PRE_DEFAULT;
      ro_latency_reg        <= `EB_RO_LATENCY_DEFAULT;
      ro_zs_reg             <= 1'b0;
      ro_compress_reg       <= 1'b0;
      busy_level_reg        <= BUSY_LEVEL_DEFAULT;
      busy_queue_reg        <= BUSY_QUEUE_DEFAULT;
      tp_crossing_reg       <= {`EB_CROSSING_W{1'b0}};
      tp_delay_reg          <= 8'd0;
      tp_count_reg          <= 16'd0;
      tp_spacing_reg        <= 16'd0;
      rate_threshold_reg    <= RATE_THRESHOLD_DEFAULT;
      rate_gate_reg         <= RATE_GATE_DEFAULT;
      spy_source_reg        <= 1'b0;
      spy_on_accept_reg     <= 1'b0;
      spy_on_test_pulse_reg <= 1'b0;
      spy_post_reg          <= SPY_POST_DEFAULT;
      playback_enable_reg   <= 1'b0;
      playback_length_reg   <= 5'd0;
      set_limits_reg        <= {`EB_LIMITS_W{1'b0}};
      input_mode_reg        <= 1'b0;
      seed_threshold_reg    <= `EB_SEED_THR_DEFAULT;
    end else if (wr_global) begin
      case (wr_word)
        WORD_ORBIT_LENGTH: begin
          orbit_length_reg <= orbit_length_merged[`EB_CROSSING_W-1:0];
        end
        WORD_VETO: begin
          veto_reg <= veto_merged[`EB_VETO_W-1:0];
        end
        WORD_SAT_CODE: begin
          sat_code_reg <= sat_code_merged[`EB_RAW_W-1:0];
        end
        WORD_DECISION_TABLE: begin
          decision_table_reg <= decision_table_merged;
        end
        WORD_READOUT_CONFIG: begin
          ro_window_reg   <= readout_config_merged[2:0];
          ro_pre_reg      <= readout_config_merged[6:4];
          ro_latency_reg  <= readout_config_merged[14:8];
          ro_zs_reg       <= readout_config_merged[16];
          ro_compress_reg <= readout_config_merged[17];
        end
        WORD_BUSY_CONFIG: begin
          busy_level_reg <= busy_config_merged[15:0];
          busy_queue_reg <= busy_config_merged[20:16];
        end
        WORD_TP_CONFIG: begin
          tp_crossing_reg <= tp_config_merged[11:0];
          tp_delay_reg    <= tp_config_merged[23:16];
        end
        WORD_TP_REPEAT: begin
          tp_count_reg   <= tp_repeat_merged[15:0];
          tp_spacing_reg <= tp_repeat_merged[31:16];
        end
        WORD_RATE_CONFIG: begin
          rate_threshold_reg <= rate_config_merged[9:0];
          rate_gate_reg      <= rate_config_merged[31:16];
        end
        WORD_SPY_CONFIG: begin
          spy_source_reg        <= spy_config_merged[0];
          spy_on_accept_reg     <= spy_config_merged[1];
          spy_on_test_pulse_reg <= spy_config_merged[2];
          spy_post_reg          <= spy_config_merged[15:8];
        end
        WORD_PLAYBACK_CONFIG: begin
          playback_enable_reg <= playback_config_merged[0];
          playback_length_reg <= playback_config_merged[12:8];
        end
        WORD_SET_LIMITS: begin
          set_limits_reg <= set_limits_merged[`EB_LIMITS_W-1:0];
        end
        WORD_INPUT_MODE: begin
          input_mode_reg <= input_mode_merged[0];
        end
        WORD_SEED_THRESHOLD: begin
          seed_threshold_reg <= seed_threshold_merged[`EB_SEED_THR_W-1:0];
        end
        default: begin
        end
      endcase
    end
  end

  assign orbit_length      = orbit_length_reg;
  assign veto              = veto_reg;
  assign sat_code          = sat_code_reg;
  assign decision_table    = decision_table_reg;
  assign ro_window         = ro_window_reg;
  assign ro_pre            = ro_pre_reg;
  assign ro_latency        = ro_latency_reg;
  assign ro_zs             = ro_zs_reg;
  assign ro_compress       = ro_compress_reg;
  assign busy_level        = busy_level_reg;
  assign busy_queue        = busy_queue_reg;
  assign tp_crossing       = tp_crossing_reg;
  assign tp_delay          = tp_delay_reg;
  assign tp_count          = tp_count_reg;
  assign tp_spacing        = tp_spacing_reg;
  assign rate_threshold    = rate_threshold_reg;
  assign rate_gate         = rate_gate_reg;
  assign spy_source        = spy_source_reg;
  assign spy_on_accept     = spy_on_accept_reg;
  assign spy_on_test_pulse = spy_on_test_pulse_reg;
  assign spy_post          = spy_post_reg;
  assign playback_enable   = playback_enable_reg;
  assign playback_length   = playback_length_reg;
  assign set_limits        = set_limits_reg;
  assign input_mode        = input_mode_reg;
  assign seed_threshold    = seed_threshold_reg;


  // read select, zero for words kept elsewhere
  reg [31:0] read_value;

  always @(*) begin
    case (rd_word)
      WORD_ORBIT_LENGTH:    read_value = orbit_length_word;
      WORD_VETO:            read_value = veto_word;
      WORD_SAT_CODE:        read_value = sat_code_word;
      WORD_DECISION_TABLE:  read_value = decision_table_reg;
      WORD_READOUT_CONFIG:  read_value = readout_config_word;
      WORD_BUSY_CONFIG:     read_value = busy_config_word;
      WORD_TP_CONFIG:       read_value = tp_config_word;
      WORD_TP_REPEAT:       read_value = tp_repeat_word;
      WORD_RATE_CONFIG:     read_value = rate_config_word;
      WORD_SPY_CONFIG:      read_value = spy_config_word;
      WORD_PLAYBACK_CONFIG: read_value = playback_config_word;
      WORD_SET_LIMITS:      read_value = set_limits_word;
      WORD_INPUT_MODE:      read_value = input_mode_word;
      WORD_SEED_THRESHOLD:  read_value = seed_threshold_word;
      default:              read_value = 32'd0;
    endcase
  end

  assign rd_value = read_value;

endmodule
