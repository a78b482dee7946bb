// Address map of the register file. Every address decodes to its region and
// to whether it may be read, written, and whether its write waits for the end
// of the commit hold-off.
`include "eb_defs.vh"

module eb_regs_map #(
    parameter NUM_SLICES = 16
) (
    input  wire [15:0] address,
    output wire [ 5:0] access
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE * NUM_SLICES;

  // global register words (address bits 7:2)
  localparam [5:0] WORD_ID = 6'd0;
  localparam [5:0] WORD_COMMIT = 6'd1;
  localparam [5:0] WORD_STATUS = 6'd2;
  localparam [5:0] WORD_STICKY = 6'd3;
  localparam [5:0] WORD_IRQ_ENABLE = 6'd4;
  localparam [5:0] WORD_COMMAND = 6'd5;
  localparam [5:0] WORD_ORBIT_COUNT = 6'd6;
  localparam [5:0] WORD_EVENT_NUMBER = 6'd7;
  localparam [5:0] WORD_OVERFLOW_COUNT = 6'd8;
  localparam [5:0] WORD_DATA_LOST_COUNT = 6'd9;
  localparam [5:0] WORD_EVENT_COUNT = 6'd10;
  localparam [5:0] WORD_LOST_COUNT = 6'd11;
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
  localparam [5:0] WORD_LEARN_CONFIG = 6'd28;
  localparam [5:0] WORD_LEARN_STATUS = 6'd29;
  localparam [5:0] WORD_INSTALL_COUNT = 6'd30;
  localparam [5:0] WORD_DISCARD_COUNT = 6'd31;
  localparam [5:0] WORD_TABLE_ADDR = 6'd32;
  localparam [5:0] WORD_TABLE_DATA = 6'd33;
  localparam [5:0] WORD_SET_LIMITS = 6'd34;
  localparam [5:0] WORD_INPUT_MODE = 6'd35;
  localparam [5:0] WORD_SEED_THRESHOLD = 6'd36;

  // LEARN_MASK words 40 to 47 share address bits 7:5
  localparam [2:0] LEARN_MASK_PAGE = 3'b101;

  // lane block words beyond the shared ones
  localparam [3:0] WORD_SPY_ADDR = 4'd4;
  localparam [3:0] WORD_SPY_DATA = 4'd5;
  localparam [3:0] WORD_PLAYBACK_ADDR = 4'd6;
  localparam [3:0] WORD_PLAYBACK_DATA = 4'd7;

  // address regions
  localparam [2:0] REGION_GLOBAL = 3'd0;
  localparam [2:0] REGION_RATE = 3'd1;
  localparam [2:0] REGION_CHANNEL = 3'd2;
  localparam [2:0] REGION_PATTERN = 3'd3;
  localparam [2:0] REGION_TABLE = 3'd4;
  localparam [2:0] REGION_SET = 3'd5;

  // Access of one address: {held, writable, readable, region}. Held writes
  // wait for the end of the commit hold-off. Address bits 1:0 are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function [5:0] access_decode;
    input [15:0] addr;
    reg readable;
    reg writable;
    reg held;
    reg [2:0] region;
    begin
      readable = 1'b0;
      writable = 1'b0;
      held     = 1'b0;
      region   = REGION_GLOBAL;
      if ((addr[15:8] == 8'd0) && (addr[7:5] == LEARN_MASK_PAGE)) begin
        readable = 1'b1;
        writable = 1'b1;
      end else if (addr[15:8] == 8'd0) begin
        case (addr[7:2])
          WORD_ID, WORD_STATUS, WORD_ORBIT_COUNT, WORD_EVENT_NUMBER,
          WORD_OVERFLOW_COUNT, WORD_DATA_LOST_COUNT, WORD_EVENT_COUNT, WORD_LOST_COUNT,
          WORD_LEARN_STATUS, WORD_INSTALL_COUNT, WORD_DISCARD_COUNT: begin
            readable = 1'b1;
          end
          WORD_STICKY, WORD_IRQ_ENABLE, WORD_LEARN_CONFIG, WORD_TABLE_ADDR: begin
            readable = 1'b1;
            writable = 1'b1;
          end
          WORD_TABLE_DATA: begin
            region   = REGION_TABLE;
            readable = 1'b1;
            writable = 1'b1;
          end
          WORD_COMMAND: begin
            writable = 1'b1;
          end
          WORD_COMMIT, WORD_ORBIT_LENGTH, WORD_VETO, WORD_SAT_CODE, WORD_DECISION_TABLE,
          WORD_READOUT_CONFIG, WORD_BUSY_CONFIG, WORD_TP_CONFIG, WORD_TP_REPEAT,
          WORD_RATE_CONFIG, WORD_SPY_CONFIG, WORD_PLAYBACK_CONFIG, WORD_SET_LIMITS,
          WORD_INPUT_MODE, WORD_SEED_THRESHOLD: begin
            readable = 1'b1;
            writable = 1'b1;
            held     = 1'b1;
          end
          default: begin
          end
        endcase
      end else if (addr[15:9] == 7'h08) begin
        region   = REGION_PATTERN;
        readable = 1'b1;
        writable = 1'b1;
        held     = 1'b1;
      end else if (addr[15:12] == 4'h3) begin
        region   = REGION_RATE;
        readable = ({22'd0, addr[11:2]} < CHANNELS);
      end else if ((addr[15:14] == 2'b01) && ({28'd0, addr[13:10]} < NUM_SLICES)) begin
        region = REGION_CHANNEL;
        if (addr[9:6] != `EB_CFG_LANE_SLOT) begin
          case (addr[5:2])
            `EB_WORD_PED_VALUE, `EB_WORD_PED_AVERAGE: begin
              readable = 1'b1;
            end
            `EB_WORD_CH_STATUS: begin
              readable = 1'b1;
              writable = 1'b1;
            end
            default: begin
              readable = 1'b1;
              writable = 1'b1;
              held     = 1'b1;
            end
          endcase
        end else begin
          case (addr[5:2])
            `EB_WORD_LANE_STATUS, `EB_WORD_LANE_ERRORS, WORD_SPY_DATA: begin
              readable = 1'b1;
            end
            `EB_WORD_LANE_STICKY, WORD_SPY_ADDR, WORD_PLAYBACK_ADDR: begin
              readable = 1'b1;
              writable = 1'b1;
            end
            WORD_PLAYBACK_DATA: begin
              writable = 1'b1;
            end
            default: begin
            end
          endcase
        end
      end else if ((addr[15:14] == 2'b10) && ({28'd0, addr[13:10]} < NUM_SLICES)) begin
        // set 0 sits in the channel block, and word 3 of a set is not used
        if ((addr[9:6] != `EB_CFG_LANE_SLOT) && (addr[5:4] != 2'd0) &&
            (addr[3:2] <= `EB_SET_FIELD_COEF4)) begin
          region   = REGION_SET;
          readable = 1'b1;
          writable = 1'b1;
          held     = 1'b1;
        end
      end
      access_decode = {held, writable, readable, region};
    end
  endfunction

  assign access = access_decode(address);

endmodule
