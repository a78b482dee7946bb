// Eyebright-PPR shared widths, fields, formats and pipeline offsets
`ifndef EB_DEFS_VH
`define EB_DEFS_VH

// Crossing structure
`define EB_PHASES 15
`define EB_PHASE_W 4
`define EB_CHANNELS_PER_SLICE 15
`define EB_CROSSING_W 12
`define EB_INDEX_W 12
`define EB_ORBIT_COUNT_W 24
`define EB_EVENT_W 24
`define EB_ECR_COUNT_W 8
`define EB_ORBIT_LENGTH_DEFAULT 12'd3563
`define EB_ORBIT_LENGTH_MIN 12'd31

// Input lane word
`define EB_LANE_W 16
`define EB_RAW_W 14
`define EB_IN_RAW 13:0
`define EB_IN_MARKER 14
`define EB_IN_PARITY 15

// Signed pedestal-subtracted sample and filter output
`define EB_D_W 15
`define EB_COEF_W 10
`define EB_DROP_W 4
`define EB_FIR_SUM_W 28
`define EB_Y_W 16
`define EB_ET_W 10
`define EB_ET_MAX 10'd1023
`define EB_JET_W 12
`define EB_JET_MAX 12'd4095
`define EB_TOTAL_W 24
`define EB_TOTAL_MAX 24'hFFFFFF

// Bunch-position correction
`define EB_CORR_W 13
`define EB_CORR_MIN 13'h1000
`define EB_CORR_MAX 13'h0FFF
`define EB_CSUM_W 29
`define EB_BUNCH_COLUMNS 5
`define EB_BUNCH_SLOTS 3
`define EB_BUNCH_WORD_W 39
`define EB_BUNCH_DEPTH 4096
`define EB_BUNCH_ADDR_W 12
`define EB_LEARN_K_W 4
`define EB_LEARN_K_MAX 4'd12
`define EB_ACC_W 25
`define EB_CHANNEL_G_W 8
`define EB_BUNCH_APPLY 0
`define EB_BUNCH_INSTALL 1
`define EB_BUNCH_INSTALLED 8

// Coefficient sets by train position
`define EB_SETS 4
`define EB_SET_W 2
`define EB_POSITION_W 8
`define EB_POSITION_MAX 8'd255
`define EB_LIMIT_W 8
`define EB_LIMIT1 7:0
`define EB_LIMIT2 15:8
`define EB_LIMIT3 23:16
`define EB_LIMITS_W 24

// Oversampled input mode: time word in the ET field of a partner's result word
`define EB_TIME_T 4:0
`define EB_TIME_T_W 5
`define EB_TIME_TIMED 5
`define EB_TIME_LIMIT 8
`define EB_SUBTIME_N_W 17
`define EB_SUBTIME_D_W 18
`define EB_SUBTIME_H_W 4
`define EB_SUBTIME_H_MAX 4'd15
`define EB_SUBTIME_HISTORY_W 20

// Pedestal tracker fixed point
`define EB_PED_FRAC_W 8
`define EB_PED_AVG_W 22
`define EB_PED_SHIFT_W 3
`define EB_PED_BAND_W 8

// Energy range codes
`define EB_RANGE_W 2
`define EB_RANGE_LOW 2'd0
`define EB_RANGE_MID 2'd1
`define EB_RANGE_HIGH 2'd2
`define EB_RANGE_SAT 2'd3

// Decision table index {range[1:0], peak, sat_n, sat_n1}
`define EB_TABLE_W 32
`define EB_TABLE_DEFAULT 32'hCCF0F0F0
`define EB_VETO_W 4
`define EB_VETO_DEFAULT 4'd2
`define EB_SAT_CODE_DEFAULT 14'd16383

// Sample word (align RAM slot, pipeline memory, spy)
`define EB_SAMPLE_RAW 13:0
`define EB_SAMPLE_MASK 14
`define EB_SAMPLE_ABOVE 15

// Result word
`define EB_RESULT_ET 9:0
`define EB_RESULT_ID 10
`define EB_RESULT_PEAK 11
`define EB_RESULT_SATID 12
`define EB_RESULT_SATPULSE 13
`define EB_RESULT_MASK 14
`define EB_RESULT_SPARE 15

// Timing tag, one per crossing, advanced one cycle per stage by the shared chain
`define EB_TAG_W 40
`define EB_TAG_PHASE 3:0
`define EB_TAG_CROSSING 15:4
`define EB_TAG_INDEX 27:16
`define EB_TAG_EMPTY 28
`define EB_TAG_ORBIT_START 29
`define EB_TAG_COMMIT 30
`define EB_TAG_TEST_PULSE 31
`define EB_TAG_SYNC 32
`define EB_TAG_VALID 33
`define EB_TAG_RESTART 34
`define EB_TAG_SET 36:35
`define EB_TAG_SETTLED 37
`define EB_TAG_SETS_ON 38
`define EB_TAG_OVERSAMPLED 39

// Pipeline offsets in cycles after the nominal arrival of word (n, c)
`define EB_OFF_ALIGN_OUT 22
`define EB_OFF_PED_OUT 24
`define EB_OFF_CORR_IN 56
`define EB_OFF_FIR_OUT 60
`define EB_OFF_LEARN_OUT 61
`define EB_OFF_LEARN 62
`define EB_OFF_BUNCH_BOUNDARY 50
`define EB_OFF_BUNCH_READ 52
`define EB_OFF_SET_SELECT 53
`define EB_OFF_LEARN_SNAPSHOT 41
`define EB_OFF_ID_IN 76
`define EB_OFF_LINK 77
`define EB_OFF_DECIDE_OUT 78
`define EB_OFF_TIME_OUT 78
`define EB_OFF_RESULT_OUT 79
`define EB_OFF_FRAME_HEADER 105
`define EB_ALIGN_READ 20

// Reset tree: one reset per unit of a slice
`define EB_SLICE_RESETS 10
`define EB_RESET_ALIGN 0
`define EB_RESET_PLAYBACK 1
`define EB_RESET_PED 2
`define EB_RESET_FIR 3
`define EB_RESET_SAT 4
`define EB_RESET_PEAK 5
`define EB_RESET_DECIDE 6
`define EB_RESET_CAL 7
`define EB_RESET_SPY 8
`define EB_RESET_BUNCH 9

// Output frame
`define EB_FRAME_WORDS 15
`define EB_PAYLOAD_WORDS 13
`define EB_PAYLOAD_BITS 208
`define EB_HEADER_CROSSING 15:4
`define EB_HEADER_NOT_VALID 3
`define EB_HEADER_TEST_PULSE 2
`define EB_HEADER_EMPTY 1
`define EB_HEADER_COMMIT 0
`define EB_CRC_INIT 16'hFFFF
`define EB_CRC_POLY 16'h1021
`define EB_TOWERS_PER_LANE 20
`define EB_JETS_PER_LANE 15

// Configuration bus word indices inside a channel block
`define EB_CFG_ADDR_W 12
`define EB_CFG_SLICE 11:8
`define EB_CFG_CHANNEL 7:4
`define EB_CFG_WORD 3:0
`define EB_CFG_LANE_SLOT 4'd15
`define EB_CFG_READ_LATENCY 2

`define EB_WORD_ALIGN 4'd0
`define EB_WORD_PED_CONFIG 4'd1
`define EB_WORD_PED_LOAD 4'd2
`define EB_WORD_PED_VALUE 4'd3
`define EB_WORD_PED_AVERAGE 4'd4
`define EB_WORD_COEF01 4'd5
`define EB_WORD_COEF23 4'd6
`define EB_WORD_COEF4 4'd7
`define EB_WORD_PEAK_THR 4'd8
`define EB_WORD_SAT_THR 4'd9
`define EB_WORD_RANGE_THR 4'd10
`define EB_WORD_CAL 4'd11
`define EB_WORD_NOISE_CUT 4'd12
`define EB_WORD_ZS_THR 4'd13
`define EB_WORD_BUNCH 4'd14
`define EB_WORD_CH_STATUS 4'd15

// Coefficient-set block: word {set, field}, set 1 to 3
`define EB_SET_WORD_SET 3:2
`define EB_SET_WORD_FIELD 1:0
`define EB_SET_FIELD_COEF01 2'd0
`define EB_SET_FIELD_COEF23 2'd1
`define EB_SET_FIELD_COEF4 2'd2

`define EB_WORD_LANE_STATUS 4'd0
`define EB_WORD_LANE_ERRORS 4'd1
`define EB_WORD_LANE_STICKY 4'd2

// Link test patterns: transmit modes and output lane numbers
`define EB_TX_MODE_W 2
`define EB_TX_FRAMES 2'd0
`define EB_TX_PRBS7 2'd1
`define EB_TX_PRBS31 2'd2
`define EB_TX_FIXED 2'd3
`define EB_OUT_LANES 20
`define EB_OUT_TOWER_BASE 0
`define EB_OUT_JET_BASE 12
`define EB_OUT_OBJECT_BASE 16
`define EB_TX_MODES_W 40
`define EB_PRBS_W 31
`define EB_PRBS7_W 7
`define EB_PRBS7_TAP 6
`define EB_PRBS31_TAP 28
`define EB_INJECT_DELAY 8
`define EB_INJECT_PRBS_SOFS 2
`define EB_INJECT_BIT 0
`define EB_COMMAND_INJECT 5

// Link test patterns: receive modes and lane checker
`define EB_RX_MODE_W 2
`define EB_RX_NORMAL 2'd0
`define EB_RX_PRBS7 2'd1
`define EB_RX_PRBS31 2'd2
`define EB_CHECK_OFF 2'd0
`define EB_CHECK_SEARCH 2'd1
`define EB_CHECK_LOCKED 2'd2
`define EB_CHECK_LOCK_WORDS 3'd4
`define EB_CHECK_LOSS_WORDS 3'd4
`define EB_CHECK_BAD_BITS 5'd4
`define EB_LINK_ERRORS_W 32
`define EB_LINK_LOSSES_W 16
`define EB_WORD_LINK_ERRORS 4'd8
`define EB_WORD_LINK_STATUS 4'd9

// Cluster seeding and object lanes
`define EB_OBJECT_ROWS 15
`define EB_OBJECT_ROW_W 4
`define EB_OBJECT_ET_W 16
`define EB_OBJECT_ET_MAX 16'hFFFF
`define EB_OBJECT_SLOTS 8
`define EB_OBJECT_COUNT_W 4
`define EB_OBJECT_W 21
`define EB_OBJECT_ROW 20:17
`define EB_OBJECT_SAT 16
`define EB_OBJECT_ET 15:0
`define EB_OBJECT_COLUMN_W 172
`define EB_OBJECT_COUNT 171:168
`define EB_SEED_THR_W 12
`define EB_SEED_THR_DEFAULT 12'd0
`define EB_OFF_CLUSTER_IN 95
`define EB_CLUSTER_STAGES 6

// Readout
`define EB_AXIS_W 64
`define EB_WINDOW_W 3
`define EB_WINDOW_DEFAULT 3'd5
`define EB_PRE_DEFAULT 3'd2
`define EB_RO_LATENCY_W 7
`define EB_RO_LATENCY_MIN 7'd16
`define EB_RO_LATENCY_MAX 7'd80
`define EB_RO_LATENCY_DEFAULT 7'd40
`define EB_PIPE_DEPTH 128
`define EB_RUN_COUNT_W 16
`define EB_EVENT_MARKER 8'hEB
`define EB_EVENT_VERSION 8'h04
`define EB_TRAILER_MARKER 8'hE0
`define EB_EVFLAG_OVERFLOW 0
`define EB_EVFLAG_DATA_LOST 1
`define EB_EVFLAG_ACCEPT_LOST 2
`define EB_EVFLAG_TEST_PULSE 3
`define EB_EVFLAG_ZS 4
`define EB_EVFLAG_EMPTY 5
`define EB_HEADER1_SET 29:28
`define EB_HEADER1_MODE 30
`define EB_HEADER1_COMPRESS 48
`define EB_TRAILER_RECORDS 23:16

// Readout compression
`define EB_COMP_WORDS 8
`define EB_COMP_WORDS_W 128
`define EB_COMP_OPTION_W 4
`define EB_COMP_K_MAX 13
`define EB_COMP_VERBATIM 4'd15
`define EB_COMP_CHANNEL_W 8
`define EB_COMP_FIRST_W 14
`define EB_COMP_CODE_W 140
`define EB_COMP_LENGTH_W 8
`define EB_COMP_STAGES 9

// AXI responses
`define EB_RESP_OKAY 2'b00
`define EB_RESP_SLVERR 2'b10

// Sticky flags
`define EB_STICKY_LEARN_DISCARD 7

`endif
