// Unit test of eb_regs against a register map written from the specification
`include "eb_defs.vh"

module eb_regs_tb;

  parameter int NUM_SLICES = 16;
  localparam int CHANNELS = 15 * NUM_SLICES;
  localparam int ORBIT_CROSSINGS = 40;
  localparam int CYCLE_LIMIT = 3_000_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // address kinds
  localparam int KIND_GLOBAL = 0;
  localparam int KIND_PATTERN = 1;
  localparam int KIND_RATE = 2;
  localparam int KIND_CHANNEL = 3;
  localparam int KIND_NONE = 4;
  localparam int KIND_TABLE = 5;
  localparam int KIND_SET = 6;

  // words of the bunch-position correction
  localparam int WORD_LEARN_CONFIG = 28;
  localparam int WORD_LEARN_STATUS = 29;
  localparam int WORD_INSTALL_COUNT = 30;
  localparam int WORD_DISCARD_COUNT = 31;
  localparam int WORD_TABLE_ADDR = 32;
  localparam int WORD_TABLE_DATA = 33;
  localparam int WORD_SET_LIMITS = 34;
  localparam int WORD_INPUT_MODE = 35;
  localparam logic [15:0] INPUT_MODE = 16'h008C;
  localparam int WORD_SEED_THRESHOLD = 36;
  localparam logic [15:0] SEED_THRESHOLD = 16'h0090;
  localparam int WORD_LEARN_MASK = 40;
  localparam logic [15:0] TABLE_ADDR = 16'h0080;
  localparam logic [15:0] TABLE_DATA = 16'h0084;
  localparam int GLOBAL_WORDS = 64;
  localparam int TABLE_RESPONSE_LIMIT = 32;
  localparam int SET_BASE = 'h8000;

  typedef struct {
    bit readable;
    bit writable;
    bit held;
    int kind;
  } access_t;

  int   errors = 0;
  int   cycle = 0;

  // clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > CYCLE_LIMIT) $fatal(1, "FAIL eb_regs_tb: timeout");
  end

  // AXI4-Lite master side
  logic [             15:0] awaddr = '0;
  logic                     awvalid = 1'b0;
  wire                      awready;
  logic [             31:0] wdata = '0;
  logic [              3:0] wstrb = '0;
  logic                     wvalid = 1'b0;
  wire                      wready;
  wire  [              1:0] bresp;
  wire                      bvalid;
  logic                     bready = 1'b0;
  logic [             15:0] araddr = '0;
  logic                     arvalid = 1'b0;
  wire                      arready;
  wire  [             31:0] rdata;
  wire  [              1:0] rresp;
  wire                      rvalid;
  logic                     rready = 1'b0;

  // configuration bus and pattern port
  wire                      cfg_write;
  wire                      cfg_read;
  wire                      cfg_set_write;
  wire                      cfg_set_read;
  wire  [             11:0] cfg_addr;
  wire  [             31:0] cfg_wdata;
  wire  [              3:0] cfg_wstrb;
  logic [             31:0] cfg_rdata;
  wire                      bp_req_valid;
  wire                      bp_req_ready;
  wire                      bp_req_write;
  wire  [              6:0] bp_req_addr;
  wire  [             31:0] bp_req_wdata;
  wire  [              3:0] bp_req_wstrb;
  logic                     bp_rsp_valid;
  logic [             31:0] bp_rsp_rdata;

  // learning and table port
  wire                      learn_enable;
  wire  [              3:0] learn_k;
  wire  [     CHANNELS-1:0] learn_mask;
  logic                     learn_collecting = 1'b0;
  logic                     learn_installing = 1'b0;
  logic                     learn_settled = 1'b0;
  logic [              7:0] learn_status_channel = '0;
  logic [             11:0] learn_status_orbit = '0;
  logic [             31:0] install_count = '0;
  logic [             31:0] discard_count = '0;
  logic                     learn_discard = 1'b0;
  wire                      table_req;
  wire                      table_write;
  wire  [              3:0] table_slice;
  wire  [              3:0] table_channel;
  wire  [             11:0] table_crossing;
  wire  [             12:0] table_wdata;
  wire  [             12:0] table_wmask;
  logic                     table_ack;
  logic [             12:0] table_rdata;

  // shadow outputs
  wire  [             11:0] orbit_length;
  wire  [              3:0] veto;
  wire  [             13:0] sat_code;
  wire  [             31:0] decision_table;
  wire  [              2:0] ro_window;
  wire  [              2:0] ro_pre;
  wire  [              6:0] ro_latency;
  wire                      ro_zs;
  wire                      ro_compress;
  wire  [             15:0] busy_level;
  wire  [              4:0] busy_queue;
  wire  [             11:0] tp_crossing;
  wire  [              7:0] tp_delay;
  wire  [             15:0] tp_count;
  wire  [             15:0] tp_spacing;
  wire  [              9:0] rate_threshold;
  wire  [             15:0] rate_gate;
  wire                      spy_source;
  wire                      spy_on_accept;
  wire                      spy_on_test_pulse;
  wire  [              7:0] spy_post;
  wire                      playback_enable;
  wire  [              4:0] playback_length;
  wire  [             23:0] set_limits;
  wire                      input_mode;
  wire  [             11:0] seed_threshold;

  // pulses out
  wire                      commit_request;
  wire                      tp_command;
  wire                      spy_trigger;
  wire                      spy_arm;
  wire                      clear_flags;
  wire                      clear_counters;
  wire                      irq;

  // status in
  logic                     synchronized = 1'b0;
  logic                     busy = 1'b0;
  logic                     all_lanes_locked = 1'b0;
  logic                     commit_pending = 1'b0;
  logic                     commit_holdoff = 1'b0;
  logic                     pattern_busy = 1'b0;
  logic                     phase_error = 1'b0;
  logic                     crossing_error = 1'b0;
  logic                     overflow = 1'b0;
  logic                     accept_lost = 1'b0;
  logic                     data_lost = 1'b0;
  logic                     event_sent = 1'b0;
  logic                     any_lane_error = 1'b0;
  logic                     any_channel_error = 1'b0;
  logic [             23:0] orbit_count = '0;
  logic [             23:0] event_number = '0;
  logic [              7:0] ecr_count = '0;

  // rate meter inputs
  logic [NUM_SLICES*10-1:0] tower_et;
  logic [    `EB_TAG_W-1:0] tag_79;

  eb_regs #(
      .NUM_SLICES(NUM_SLICES)
  ) dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_axil_awaddr       (awaddr),
      .s_axil_awvalid      (awvalid),
      .s_axil_awready      (awready),
      .s_axil_wdata        (wdata),
      .s_axil_wstrb        (wstrb),
      .s_axil_wvalid       (wvalid),
      .s_axil_wready       (wready),
      .s_axil_bresp        (bresp),
      .s_axil_bvalid       (bvalid),
      .s_axil_bready       (bready),
      .s_axil_araddr       (araddr),
      .s_axil_arvalid      (arvalid),
      .s_axil_arready      (arready),
      .s_axil_rdata        (rdata),
      .s_axil_rresp        (rresp),
      .s_axil_rvalid       (rvalid),
      .s_axil_rready       (rready),
      .cfg_write           (cfg_write),
      .cfg_read            (cfg_read),
      .cfg_set_write       (cfg_set_write),
      .cfg_set_read        (cfg_set_read),
      .cfg_addr            (cfg_addr),
      .cfg_wdata           (cfg_wdata),
      .cfg_wstrb           (cfg_wstrb),
      .cfg_rdata           (cfg_rdata),
      .orbit_length        (orbit_length),
      .veto                (veto),
      .sat_code            (sat_code),
      .decision_table      (decision_table),
      .ro_window           (ro_window),
      .ro_pre              (ro_pre),
      .ro_latency          (ro_latency),
      .ro_zs               (ro_zs),
      .ro_compress         (ro_compress),
      .busy_level          (busy_level),
      .busy_queue          (busy_queue),
      .tp_crossing         (tp_crossing),
      .tp_delay            (tp_delay),
      .tp_count            (tp_count),
      .tp_spacing          (tp_spacing),
      .rate_threshold      (rate_threshold),
      .rate_gate           (rate_gate),
      .spy_source          (spy_source),
      .spy_on_accept       (spy_on_accept),
      .spy_on_test_pulse   (spy_on_test_pulse),
      .spy_post            (spy_post),
      .playback_enable     (playback_enable),
      .playback_length     (playback_length),
      .set_limits          (set_limits),
      .input_mode          (input_mode),
      .seed_threshold      (seed_threshold),
      .commit_request      (commit_request),
      .tp_command          (tp_command),
      .spy_trigger         (spy_trigger),
      .spy_arm             (spy_arm),
      .clear_flags         (clear_flags),
      .clear_counters      (clear_counters),
      .bp_req_valid        (bp_req_valid),
      .bp_req_ready        (bp_req_ready),
      .bp_req_write        (bp_req_write),
      .bp_req_addr         (bp_req_addr),
      .bp_req_wdata        (bp_req_wdata),
      .bp_req_wstrb        (bp_req_wstrb),
      .bp_rsp_valid        (bp_rsp_valid),
      .bp_rsp_rdata        (bp_rsp_rdata),
      .learn_enable        (learn_enable),
      .learn_k             (learn_k),
      .learn_mask          (learn_mask),
      .learn_collecting    (learn_collecting),
      .learn_installing    (learn_installing),
      .learn_settled       (learn_settled),
      .learn_status_channel(learn_status_channel),
      .learn_status_orbit  (learn_status_orbit),
      .install_count       (install_count),
      .discard_count       (discard_count),
      .learn_discard       (learn_discard),
      .table_req           (table_req),
      .table_write         (table_write),
      .table_slice         (table_slice),
      .table_channel       (table_channel),
      .table_crossing      (table_crossing),
      .table_wdata         (table_wdata),
      .table_wmask         (table_wmask),
      .table_ack           (table_ack),
      .table_rdata         (table_rdata),
      .synchronized        (synchronized),
      .busy                (busy),
      .all_lanes_locked    (all_lanes_locked),
      .commit_pending      (commit_pending),
      .commit_holdoff      (commit_holdoff),
      .write_hold          (commit_holdoff),
      .pattern_busy        (pattern_busy),
      .phase_error         (phase_error),
      .crossing_error      (crossing_error),
      .overflow            (overflow),
      .accept_lost         (accept_lost),
      .data_lost           (data_lost),
      .event_sent          (event_sent),
      .any_lane_error      (any_lane_error),
      .any_channel_error   (any_channel_error),
      .orbit_count         (orbit_count),
      .event_number        (event_number),
      .ecr_count           (ecr_count),
      .tower_et            (tower_et),
      .tag_79              (tag_79),
      .irq                 (irq)
  );

  task automatic fail(input string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
  endtask

  // ---------------------------------------------------------------------
  // Register map from the specification

  function automatic access_t classify(logic [15:0] addr);
    access_t a;
    int word;
    int slice;
    int slot;
    int channel_word;
    int set;
    int set_word;
    a = '{readable: 0, writable: 0, held: 0, kind: KIND_NONE};
    word = int'(addr[15:2]);
    if (addr < 16'h0100) begin
      a.kind = KIND_GLOBAL;
      case (word)
        0, 2, 6, 7, 8, 9, 10, 11, 29, 30, 31: a.readable = 1;
        1, 34, 35, 36: begin
          a.readable = 1;
          a.writable = 1;
          a.held = 1;
        end
        3, 4, 28, 32: begin
          a.readable = 1;
          a.writable = 1;
        end
        33: begin
          a.readable = 1;
          a.writable = 1;
          a.kind = KIND_TABLE;
        end
        5: a.writable = 1;
        default: begin
          if (word >= 16 && word <= 26) begin
            a.readable = 1;
            a.writable = 1;
            a.held = 1;
          end else if (word >= 40 && word <= 47) begin
            a.readable = 1;
            a.writable = 1;
          end
        end
      endcase
      if (!a.readable && !a.writable) a.kind = KIND_NONE;
    end else if (addr >= 16'h1000 && addr <= 16'h11FF) begin
      a = '{readable: 1, writable: 1, held: 1, kind: KIND_PATTERN};
    end else if (int'(addr) >= 'h3000 && int'(addr) < 'h3000 + 4 * CHANNELS) begin
      a = '{readable: 1, writable: 0, held: 0, kind: KIND_RATE};
    end else if (int'(addr) >= 'h4000 && int'(addr) < 'h4000 + 'h400 * NUM_SLICES) begin
      slice = (int'(addr) - 'h4000) / 'h400;
      slot = ((int'(addr) - 'h4000) % 'h400) / 'h40;
      channel_word = ((int'(addr) - 'h4000) % 'h40) / 4;
      a.kind = KIND_CHANNEL;
      if (slot < 15) begin
        if (channel_word <= 2 || (channel_word >= 5 && channel_word <= 14)) begin
          a.readable = 1;
          a.writable = 1;
          a.held = 1;
        end else if (channel_word == 3 || channel_word == 4) begin
          a.readable = 1;
        end else if (channel_word == 15) begin
          a.readable = 1;
          a.writable = 1;
        end
      end else begin
        case (channel_word)
          0, 1, 5: a.readable = 1;
          2, 4, 6: begin
            a.readable = 1;
            a.writable = 1;
          end
          7: a.writable = 1;
          default: ;
        endcase
      end
      if (!a.readable && !a.writable) a.kind = KIND_NONE;
      if (slice >= NUM_SLICES) a.kind = KIND_NONE;
    end else if (int'(addr) >= SET_BASE && int'(addr) < SET_BASE + 'h400 * NUM_SLICES) begin
      // set k of channel c at 0x8000 + 0x400*s + 0x40*c + 0x10*k + 4*w
      slot = ((int'(addr) - SET_BASE) % 'h400) / 'h40;
      set = ((int'(addr) - SET_BASE) % 'h40) / 'h10;
      set_word = ((int'(addr) - SET_BASE) % 'h10) / 4;
      if (slot < 15 && set >= 1 && set_word <= 2)
        a = '{readable: 1, writable: 1, held: 1, kind: KIND_SET};
    end
    return a;
  endfunction

  // writable field bits and defaults of the global read-write registers
  // LEARN_MASK bits of the channels the build has
  function automatic logic [31:0] learn_mask_bits(int word);
    logic [31:0] bits;
    for (int b = 0; b < 32; b++) bits[b] = (32 * (word - WORD_LEARN_MASK) + b < CHANNELS);
    return bits;
  endfunction

  function automatic logic [31:0] global_mask(int word);
    if (word >= WORD_LEARN_MASK && word < WORD_LEARN_MASK + 8) return learn_mask_bits(word);
    case (word)
      4: return 32'h0000_00FF;
      28: return 32'h0000_0F01;
      32: return 32'h80FF_0FFF;
      34: return 32'h00FF_FFFF;
      35: return 32'h0000_0001;
      36: return 32'h0000_0FFF;
      16: return 32'h0000_0FFF;
      17: return 32'h0000_000F;
      18: return 32'h0000_3FFF;
      19: return 32'hFFFF_FFFF;
      20: return 32'h0003_7F77;
      21: return 32'h001F_FFFF;
      22: return 32'h00FF_0FFF;
      23: return 32'hFFFF_FFFF;
      24: return 32'hFFFF_03FF;
      25: return 32'h0000_FF07;
      26: return 32'h0000_1F01;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] global_default(int word);
    case (word)
      16: return 32'd3563;
      17: return 32'd2;
      18: return 32'd16383;
      19: return 32'hCCF0_F0F0;
      20: return (32'd40 << 8) | (32'd2 << 4) | 32'd5;
      21: return (32'd12 << 16) | (32'd6144 * NUM_SLICES / 16);
      24: return (32'd1 << 16) | 32'd1;
      25: return 32'd16 << 8;
      36: return 32'd0;
      default: return 32'h0;
    endcase
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, logic [31:0] data,
                                        logic [3:0] strb);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) result[b*8+:8] = strb[b] ? data[b*8+:8] : old_value[b*8+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------
  // Model of the register state, updated at every write handshake

  logic [31:0] model_reg[GLOBAL_WORDS];
  logic [4:0] model_sticky;
  logic model_discard;
  logic [31:0] model_overflow_count;
  logic [31:0] model_data_lost_count;
  logic [31:0] model_event_count;
  logic [31:0] model_lost_count;
  logic model_irq;
  logic [4:0] model_command;
  logic model_commit;
  int write_handshakes = 0;
  int held_writes_in_holdoff = 0;

  wire write_handshake = awvalid && awready && wvalid && wready;

  typedef logic [31:0] word_array_t[GLOBAL_WORDS];

  function automatic word_array_t default_registers();
    word_array_t r;
    for (int w = 0; w < GLOBAL_WORDS; w++) r[w] = global_default(w);
    return r;
  endfunction

  // A TABLE_DATA access to an existing channel steps x when the increment
  // bit is set. The access and its step come before every TABLE_ADDR write
  // whose handshake follows the access's own handshake (AW and W, or AR), so
  // the model steps x at that handshake, and nothing can read TABLE_ADDR
  // between there and the answer. A TABLE_ADDR write in the cycle of the AR
  // handshake comes first here, as in the unit.
  function automatic logic [31:0] table_addr_stepped(logic [31:0] addr);
    if (addr[31] && int'(addr[23:16]) < CHANNELS) addr[11:0] = addr[11:0] + 12'd1;
    return addr;
  endfunction

  always @(posedge clk) begin
    logic [4:0] sticky_clear;
    logic counters_clear;
    logic [31:0] next_reg[GLOBAL_WORDS];
    logic discard_clear;
    access_t a;
    int word;
    if (!rst_n) begin
      model_reg <= default_registers();
      model_sticky <= '0;
      model_discard <= 1'b0;
      model_overflow_count <= '0;
      model_data_lost_count <= '0;
      model_event_count <= '0;
      model_lost_count <= '0;
      model_irq <= 1'b0;
      model_command <= '0;
      model_commit <= 1'b0;
    end else begin
      // irq is the registered OR of the enabled flags of the cycle before
      if (irq !== model_irq) fail($sformatf("irq %b, expected %b", irq, model_irq));
      if ({tp_command, spy_trigger, spy_arm, clear_flags, clear_counters} !==
          {model_command[0], model_command[1], model_command[2], model_command[3], model_command[4]})
        fail($sformatf(
             "command pulses %b, expected %b",
             {
               clear_counters, clear_flags, spy_arm, spy_trigger, tp_command
             },
             model_command
             ));
      if (commit_request !== model_commit)
        fail($sformatf("commit_request %b, expected %b", commit_request, model_commit));

      sticky_clear = '0;
      discard_clear = 1'b0;
      counters_clear = 1'b0;
      next_reg = model_reg;

      model_command <= '0;
      model_commit  <= 1'b0;
      if (write_handshake) begin
        write_handshakes++;
        a = classify(awaddr);
        word = int'(awaddr[15:2]);
        if (a.held && commit_holdoff) held_writes_in_holdoff++;
        if (a.kind == KIND_TABLE)
          next_reg[WORD_TABLE_ADDR] = table_addr_stepped(model_reg[WORD_TABLE_ADDR]);
        if (a.kind == KIND_GLOBAL && a.writable) begin
          case (word)
            1: model_commit <= wstrb[0] && wdata[0];
            3: begin
              sticky_clear  = wstrb[0] ? wdata[4:0] : 5'd0;
              discard_clear = wstrb[0] && wdata[7];
            end
            5: begin
              model_command <= wstrb[0] ? wdata[4:0] : 5'd0;
              counters_clear = wstrb[0] && wdata[4];
            end
            default: next_reg[word] = merge(model_reg[word], wdata, wstrb) & global_mask(word);
          endcase
        end
      end
      if (arvalid && arready && araddr == TABLE_DATA)
        next_reg[WORD_TABLE_ADDR] = table_addr_stepped(next_reg[WORD_TABLE_ADDR]);
      model_irq <= |({model_discard, any_channel_error, any_lane_error, model_sticky} &
                     model_reg[4][7:0]);
      model_sticky <= (model_sticky & ~sticky_clear) |
          {data_lost, accept_lost, overflow, crossing_error, phase_error};
      model_discard <= (model_discard && !discard_clear) || learn_discard;
      model_overflow_count <= counters_clear ? 0 : model_overflow_count + overflow;
      model_data_lost_count <= counters_clear ? 0 : model_data_lost_count + data_lost;
      model_event_count <= counters_clear ? 0 : model_event_count + event_sent;
      model_lost_count <= counters_clear ? 0 : model_lost_count + accept_lost;
      model_reg <= next_reg;
    end
  end

  function automatic logic [31:0] expected_global(int word);
    case (word)
      0: return {16'hEB50, 8'(NUM_SLICES), 4'd1, 4'd5};
      1: return {29'd0, pattern_busy, commit_holdoff, commit_pending};
      2: return {29'd0, all_lanes_locked, busy, synchronized};
      3: return {24'd0, model_discard, any_channel_error, any_lane_error, model_sticky};
      6: return {8'd0, orbit_count};
      7: return {ecr_count, event_number};
      8: return model_overflow_count;
      9: return model_data_lost_count;
      10: return model_event_count;
      11: return model_lost_count;
      29:
      return {
        4'd0,
        learn_status_orbit,
        learn_status_channel,
        5'd0,
        learn_settled,
        learn_installing,
        learn_collecting
      };
      30: return install_count;
      31: return discard_count;
      default: return model_reg[word];
    endcase
  endfunction

  task automatic check_wires();
    logic [31:0] expected;
    logic [31:0] seen;
    for (int word = 16; word <= 26; word++) begin
      expected = model_reg[word];
      case (word)
        16: seen = {20'd0, orbit_length};
        17: seen = {28'd0, veto};
        18: seen = {18'd0, sat_code};
        19: seen = decision_table;
        20: seen = {14'd0, ro_compress, ro_zs, 1'b0, ro_latency, 1'b0, ro_pre, 1'b0, ro_window};
        21: seen = {11'd0, busy_queue, busy_level};
        22: seen = {8'd0, tp_delay, 4'd0, tp_crossing};
        23: seen = {tp_spacing, tp_count};
        24: seen = {rate_gate, 6'd0, rate_threshold};
        25: seen = {16'd0, spy_post, 5'd0, spy_on_test_pulse, spy_on_accept, spy_source};
        default: seen = {19'd0, playback_length, 7'd0, playback_enable};
      endcase
      if (seen !== expected)
        fail($sformatf(
             "shadow output of word 0x%02x is 0x%08x, expected 0x%08x", word * 4, seen, expected));
    end
    if ({learn_k, learn_enable} !== {model_reg[WORD_LEARN_CONFIG][11:8], model_reg[WORD_LEARN_CONFIG][0]})
      fail($sformatf(
           "learn_k %0d enable %b against LEARN_CONFIG 0x%08x",
           learn_k,
           learn_enable,
           model_reg[WORD_LEARN_CONFIG]
           ));
    if ({8'd0, set_limits} !== model_reg[WORD_SET_LIMITS])
      fail($sformatf(
           "set_limits 0x%06x against SET_LIMITS 0x%08x", set_limits, model_reg[WORD_SET_LIMITS]));
    if ({31'd0, input_mode} !== model_reg[WORD_INPUT_MODE])
      fail($sformatf(
           "input_mode %b against INPUT_MODE 0x%08x", input_mode, model_reg[WORD_INPUT_MODE]));
    if ({20'd0, seed_threshold} !== model_reg[WORD_SEED_THRESHOLD])
      fail($sformatf(
           "seed_threshold 0x%03x against SEED_THRESHOLD 0x%08x",
           seed_threshold,
           model_reg[WORD_SEED_THRESHOLD]
           ));
    for (int g = 0; g < CHANNELS; g++)
      if (learn_mask[g] !== model_reg[WORD_LEARN_MASK+g/32][g%32]) begin
        fail($sformatf("learn_mask bit %0d is %b", g, learn_mask[g]));
        break;
      end
  endtask

  // ---------------------------------------------------------------------
  // Configuration bus responder: units register their read data, the slice
  // registers again and the top once more, so data returns 3 cycles later.
  // The set blocks answer the set strobes from a store of their own, with the
  // same latency.

  logic [31:0] cfg_store[4096];
  logic [31:0] cfg_set_store[4096];
  logic [31:0] cfg_pipe[2];
  int cfg_writes = 0;
  int cfg_reads = 0;
  int cfg_set_writes = 0;
  int cfg_set_reads = 0;
  logic [11:0] cfg_last_addr;
  logic [31:0] cfg_last_wdata;
  logic [3:0] cfg_last_wstrb;
  logic cfg_last_set;

  initial begin
    for (int a = 0; a < 4096; a++) begin
      cfg_store[a] = 32'h5A5A_0000 ^ (a * 32'h9E37_79B1);
      cfg_set_store[a] = 32'hC3C3_0000 ^ (a * 32'h85EB_CA6B);
    end
    cfg_rdata   = '0;
    cfg_pipe[0] = '0;
    cfg_pipe[1] = '0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      cfg_pipe[0] <= '0;
      cfg_pipe[1] <= '0;
      cfg_rdata   <= '0;
    end else begin
      if (int'(cfg_write) + int'(cfg_read) + int'(cfg_set_write) + int'(cfg_set_read) > 1)
        fail($sformatf(
             "configuration strobes together: write %b read %b set_write %b set_read %b",
             cfg_write,
             cfg_read,
             cfg_set_write,
             cfg_set_read
             ));
      cfg_pipe[0] <= cfg_read ? cfg_store[cfg_addr] :
          cfg_set_read ? cfg_set_store[cfg_addr] : 32'd0;
      cfg_pipe[1] <= cfg_pipe[0];
      cfg_rdata <= cfg_pipe[1];
      if (cfg_read) cfg_reads++;
      if (cfg_set_read) cfg_set_reads++;
      if (cfg_write || cfg_set_write) begin
        cfg_last_addr  <= cfg_addr;
        cfg_last_wdata <= cfg_wdata;
        cfg_last_wstrb <= cfg_wstrb;
        cfg_last_set   <= cfg_set_write;
      end
      if (cfg_write) begin
        cfg_writes++;
        cfg_store[cfg_addr] <= merge(cfg_store[cfg_addr], cfg_wdata, cfg_wstrb);
      end
      if (cfg_set_write) begin
        cfg_set_writes++;
        cfg_set_store[cfg_addr] <= merge(cfg_set_store[cfg_addr], cfg_wdata, cfg_wstrb);
      end
    end
  end

  // ---------------------------------------------------------------------
  // Bunch-pattern responder standing in for eb_timing. Ready drops with the
  // hold-off and whenever the test holds the copy-back.

  logic [31:0] pattern_store[128];
  logic pattern_copy = 1'b0;
  logic pattern_ready_random = 1'b1;
  int pattern_ready_percent = 100;
  int pattern_requests = 0;
  int pattern_countdown = 0;
  logic [31:0] pattern_data;

  assign bp_req_ready = rst_n && !pattern_copy && !commit_holdoff && pattern_ready_random;

  initial begin
    for (int w = 0; w < 128; w++) pattern_store[w] = $urandom;
    bp_rsp_valid = 1'b0;
    bp_rsp_rdata = '0;
  end

  always @(negedge clk) pattern_ready_random <= ($urandom_range(0, 99) < pattern_ready_percent);

  always @(posedge clk) begin
    int latency;
    bp_rsp_valid <= 1'b0;
    if (!rst_n) begin
      pattern_countdown <= 0;
    end else if (bp_req_valid && bp_req_ready) begin
      pattern_requests++;
      if (bp_req_write) begin
        pattern_store[bp_req_addr] <= merge(pattern_store[bp_req_addr], bp_req_wdata, bp_req_wstrb);
        pattern_data <= 32'd0;
      end else begin
        pattern_data <= pattern_store[bp_req_addr];
      end
      latency = $urandom_range(0, 3);
      if (latency == 0) begin
        bp_rsp_valid <= 1'b1;
        bp_rsp_rdata <= bp_req_write ? 32'd0 : pattern_store[bp_req_addr];
      end
      pattern_countdown <= latency;
    end else if (pattern_countdown > 0) begin
      pattern_countdown <= pattern_countdown - 1;
      if (pattern_countdown == 1) begin
        bp_rsp_valid <= 1'b1;
        bp_rsp_rdata <= pattern_data;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Table-port responder standing in for eb_top and the slices. Entries never
  // written read as a fixed scramble of their address. The answer comes
  // table_delay_min to table_delay_max cycles after the request.

  logic [12:0] table_store[int];
  int table_delay_min = 1;
  int table_delay_max = 24;
  int table_requests = 0;
  int table_countdown = 0;
  logic table_open = 1'b0;
  logic table_seen_write;
  logic [3:0] table_seen_slice;
  logic [3:0] table_seen_channel;
  logic [11:0] table_seen_crossing;
  logic [12:0] table_seen_wdata;
  logic [12:0] table_seen_wmask;

  function automatic int table_key(int slice, int channel, int crossing);
    return (slice * 16 + channel) * 4096 + crossing;
  endfunction

  function automatic logic [12:0] table_entry(int key);
    if (table_store.exists(key)) return table_store[key];
    return 13'((key * 32'h9E37_79B1) >> 11);
  endfunction

  // entry (g, x) as the specification names it
  function automatic logic [12:0] table_entry_g(int g, int x);
    return table_entry(table_key(g / 15, g % 15, x));
  endfunction

  initial begin
    table_ack   = 1'b0;
    table_rdata = '0;
  end

  task automatic table_answer();
    int key = table_key(
        int'(table_seen_slice), int'(table_seen_channel), int'(table_seen_crossing)
    );
    logic [12:0] old_value = table_entry(key);
    table_ack <= 1'b1;
    if (table_seen_write) begin
      table_store[key] = (old_value & ~table_seen_wmask) | (table_seen_wdata & table_seen_wmask);
      table_rdata <= '0;
    end else begin
      table_rdata <= old_value;
    end
    table_open = 1'b0;
  endtask

  always @(posedge clk) begin
    table_ack   <= 1'b0;
    table_rdata <= '0;
    if (!rst_n) begin
      table_open = 1'b0;
    end else if (table_req) begin
      if (table_open) fail("table request while one is outstanding");
      if (int'(table_slice) >= NUM_SLICES || table_channel >= 4'd15)
        fail($sformatf("table request to slice %0d channel %0d", table_slice, table_channel));
      table_requests++;
      table_open = 1'b1;
      table_seen_write = table_write;
      table_seen_slice = table_slice;
      table_seen_channel = table_channel;
      table_seen_crossing = table_crossing;
      table_seen_wdata = table_wdata;
      table_seen_wmask = table_wmask;
      table_countdown = $urandom_range(table_delay_min, table_delay_max) - 1;
      if (table_countdown == 0) table_answer();
    end else if (table_open) begin
      if ({table_write, table_slice, table_channel, table_crossing, table_wdata, table_wmask} !==
          {table_seen_write, table_seen_slice, table_seen_channel, table_seen_crossing,
           table_seen_wdata, table_seen_wmask})
        fail("table request fields changed before the answer");
      table_countdown--;
      if (table_countdown == 0) table_answer();
    end
  end

  // response time of every TABLE_DATA access, from the later of AW and W
  // (taken together by this slave) or from AR
  int table_write_start = -1;
  int table_read_start = -1;
  int table_write_worst = 0;
  int table_read_worst = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      table_write_start = -1;
      table_read_start  = -1;
    end else begin
      if (awvalid && awready && awaddr == TABLE_DATA) table_write_start = cycle;
      if (arvalid && arready && araddr == TABLE_DATA) table_read_start = cycle;
      if (bvalid && table_write_start >= 0) begin
        if (cycle - table_write_start > table_write_worst)
          table_write_worst = cycle - table_write_start;
        if (cycle - table_write_start > TABLE_RESPONSE_LIMIT)
          fail($sformatf(
               "TABLE_DATA write answered %0d cycles after its handshake", cycle - table_write_start
               ));
        table_write_start = -1;
      end
      if (rvalid && table_read_start >= 0) begin
        if (cycle - table_read_start > table_read_worst)
          table_read_worst = cycle - table_read_start;
        if (cycle - table_read_start > TABLE_RESPONSE_LIMIT)
          fail($sformatf(
               "TABLE_DATA read answered %0d cycles after its handshake", cycle - table_read_start
               ));
        table_read_start = -1;
      end
    end
  end

  // ---------------------------------------------------------------------
  // Timing tag at offset 79, tower ET and an independent rate-meter count

  int tag_phase = 0;
  int tag_crossing = 0;
  logic tag_valid = 1'b0;
  logic commit_armed = 1'b0;
  logic commit_crossing = 1'b0;
  logic jump_request = 1'b0;
  int jump_phase = 0;
  int et_low = 0;
  int et_high = 1023;
  int mode_percent = 0;
  logic tag_mode = 1'b0;
  int partner_skips = 0;

  int rate_threshold_active;
  int rate_gate_active;
  int rate_orbits;
  logic rate_gate_end;
  int rate_gate_ends = 0;
  int rate_count[];
  int rate_bank[];

  task automatic rate_model_reset();
    rate_threshold_active = 1;
    rate_gate_active = 1;
    rate_orbits = 0;
    rate_gate_end = 1'b0;
    foreach (rate_count[g]) begin
      rate_count[g] = 0;
      rate_bank[g]  = 0;
    end
  endtask

  initial begin
    rate_count = new[CHANNELS];
    rate_bank  = new[CHANNELS];
    rate_model_reset();
    tag_79   = '0;
    tower_et = '0;
  end

  // one cycle of the rate meter as the specification describes it
  task automatic rate_model_step(logic [`EB_TAG_W-1:0] tag, logic [NUM_SLICES*10-1:0] et);
    int   phase;
    int   gate;
    logic hit;
    int   g;
    if (!tag[`EB_TAG_VALID]) return;
    phase = int'(tag[`EB_TAG_PHASE]);
    if (phase == 0) begin
      if (tag[`EB_TAG_COMMIT]) begin
        gate = int'(model_reg[24][31:16]);
        rate_threshold_active = int'(model_reg[24][9:0]);
        rate_gate_active = (gate == 0) ? 1 : gate;
      end
      rate_gate_end = 1'b0;
      if (tag[`EB_TAG_ORBIT_START]) begin
        rate_orbits++;
        if ($test$plusargs("rate_debug"))
          $display(
              "orbit start at cycle %0d: orbit %0d of gate %0d",
              cycle,
              rate_orbits,
              rate_gate_active
          );
        if (rate_orbits >= rate_gate_active) begin
          rate_gate_end = 1'b1;
          rate_orbits   = 0;
          rate_gate_ends++;
        end
      end
    end
    if (phase >= 15) return;
    for (int s = 0; s < NUM_SLICES; s++) begin
      g   = 15 * s + phase;
      hit = int'(et[s*10+:10]) >= rate_threshold_active;
      // partner channels count nothing in oversampled crossings
      if (tag[`EB_TAG_OVERSAMPLED] && (s % 2 == 1)) begin
        if (hit) partner_skips++;
        hit = 1'b0;
      end
      if (rate_gate_end) begin
        rate_bank[g]  = rate_count[g];
        rate_count[g] = int'(hit);
      end else if (hit && rate_count[g] < 65535) begin
        rate_count[g]++;
      end
    end
  endtask

  always @(posedge clk) begin
    logic [`EB_TAG_W-1:0] next_tag;
    int next_phase;
    int next_crossing;
    if (!rst_n) begin
      rate_model_reset();
      tag_phase <= 0;
      tag_crossing <= 0;
      tag_mode <= 1'b0;
      commit_crossing <= 1'b0;
      tag_79 <= '0;
      tower_et <= '0;
    end else begin
      rate_model_step(tag_79, tower_et);

      if (jump_request && tag_phase == jump_phase) begin
        next_phase = 0;
        next_crossing = 0;
        jump_request = 1'b0;
      end else if (tag_phase == 14) begin
        next_phase = 0;
        next_crossing = (tag_crossing + 1) % ORBIT_CROSSINGS;
      end else begin
        next_phase = tag_phase + 1;
        next_crossing = tag_crossing;
      end
      next_tag = '0;
      next_tag[`EB_TAG_PHASE] = next_phase[3:0];
      next_tag[`EB_TAG_CROSSING] = next_crossing[11:0];
      next_tag[`EB_TAG_ORBIT_START] = (next_crossing == 0);
      next_tag[`EB_TAG_COMMIT] = (next_phase == 0) ? ((next_crossing == 0) && commit_armed) : commit_crossing;
      if (next_phase == 0) begin
        commit_crossing <= (next_crossing == 0) && commit_armed;
        if (next_crossing == 0) commit_armed = 1'b0;
      end
      if (next_phase == 0) begin
        next_tag[`EB_TAG_OVERSAMPLED] = ($urandom_range(0, 99) < mode_percent);
      end else begin
        next_tag[`EB_TAG_OVERSAMPLED] = tag_mode;
      end
      tag_mode <= next_tag[`EB_TAG_OVERSAMPLED];
      tag_phase <= next_phase;
      tag_crossing <= next_crossing;
      next_tag[`EB_TAG_VALID] = tag_valid;
      tag_79 <= next_tag;
      for (int s = 0; s < NUM_SLICES; s++)
      tower_et[s*10+:10] <= 10'($urandom_range(et_low, et_high));
    end
  end

  // ---------------------------------------------------------------------
  // AXI4-Lite master. Signals change at the falling edge, and the handshakes
  // are taken from what the rising edge saw.

  logic aw_seen;
  logic w_seen;
  logic b_seen;
  logic ar_seen;
  logic r_seen;
  logic [1:0] bresp_seen;
  logic [1:0] rresp_seen;
  logic [31:0] rdata_seen;
  int awready_cycles = 0;

  always @(posedge clk) begin
    aw_seen <= awvalid && awready;
    w_seen  <= wvalid && wready;
    b_seen  <= bvalid && bready;
    ar_seen <= arvalid && arready;
    r_seen  <= rvalid && rready;
    if (bvalid && bready) bresp_seen <= bresp;
    if (rvalid && rready) begin
      rresp_seen <= rresp;
      rdata_seen <= rdata;
    end
    if (awready || wready) awready_cycles++;
  end

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // order 0 sends address and data together, 1 the address first, 2 the data first
  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp, input int order = 0, input int gap = 0);
    int address_delay;
    int data_delay;
    int response_delay;
    int waited;
    address_delay  = (order == 2) ? gap : 0;
    data_delay     = (order == 1) ? gap : 0;
    response_delay = $urandom_range(0, 3);
    fork
      begin
        repeat (address_delay) @(negedge clk);
        awaddr  = addr;
        awvalid = 1'b1;
        do @(negedge clk); while (!aw_seen);
        awvalid = 1'b0;
        awaddr  = 16'($urandom);
      end
      begin
        repeat (data_delay) @(negedge clk);
        wdata  = data;
        wstrb  = strb;
        wvalid = 1'b1;
        do @(negedge clk); while (!w_seen);
        wvalid = 1'b0;
        wdata  = $urandom;
      end
      begin
        repeat (response_delay) @(negedge clk);
        bready = 1'b1;
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
          if (waited == 2000) fail($sformatf("write of 0x%04x has no response", addr));
        end while (!b_seen);
        bready = 1'b0;
      end
    join
    resp = bresp_seen;
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int response_delay;
    int waited;
    response_delay = $urandom_range(0, 3);
    fork
      begin
        araddr  = addr;
        arvalid = 1'b1;
        do @(negedge clk); while (!ar_seen);
        arvalid = 1'b0;
        araddr  = 16'($urandom);
      end
      begin
        repeat (response_delay) @(negedge clk);
        rready = 1'b1;
        waited = 0;
        do begin
          @(negedge clk);
          waited++;
          if (waited == 2000) fail($sformatf("read of 0x%04x has no response", addr));
        end while (!r_seen);
        rready = 1'b0;
      end
    join
    data = rdata_seen;
    resp = rresp_seen;
  endtask

  task automatic write_expect(input logic [15:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, input logic [1:0] expected,
                              input int order = 0, input int gap = 0);
    logic [1:0] resp;
    axi_write(addr, data, strb, resp, order, gap);
    if (resp !== expected)
      fail($sformatf("write 0x%04x answered %b, expected %b", addr, resp, expected));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] expected_data,
                             input logic [1:0] expected);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    if (resp !== expected)
      fail($sformatf("read 0x%04x answered %b, expected %b", addr, resp, expected));
    else if (data !== expected_data)
      fail($sformatf("read 0x%04x gave 0x%08x, expected 0x%08x", addr, data, expected_data));
  endtask

  task automatic apply_reset(int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    bready = 1'b0;
    rready = 1'b0;
    commit_holdoff = 1'b0;
    pattern_copy = 1'b0;
    tag_valid = 1'b0;
    wait_cycles(cycles);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------
  // Tests

  // every global register after reset, and the shadow outputs
  task automatic test_reset_values();
    for (int word = 0; word < GLOBAL_WORDS; word++) begin
      access_t a = classify(16'(word * 4));
      if (a.kind == KIND_TABLE) continue;
      if (a.readable) read_expect(16'(word * 4), expected_global(word), OKAY);
      else read_expect(16'(word * 4), 32'd0, SLVERR);
    end
    check_wires();
    if (model_reg[21][15:0] != 16'(384 * NUM_SLICES))
      fail("busy level default is not three quarters");
  endtask

  // access types, unmapped addresses, and no side effect of a refused access
  task automatic test_access_types();
    int writes_before;
    int pattern_before;
    int table_before;
    logic [15:0] addr;
    logic [31:0] data;
    writes_before        = cfg_writes + cfg_reads + cfg_set_writes + cfg_set_reads;
    pattern_before       = pattern_requests;
    table_before         = table_requests;
    // status values seen live
    synchronized         = 1'b1;
    all_lanes_locked     = 1'b1;
    orbit_count          = 24'hABCDEF;
    event_number         = 24'h123456;
    ecr_count            = 8'h9A;
    commit_pending       = 1'b1;
    pattern_busy         = 1'b1;
    learn_collecting     = 1'b1;
    learn_settled        = 1'b1;
    learn_status_channel = 8'hC5;
    learn_status_orbit   = 12'hA5B;
    install_count        = 32'h8000_0001;
    discard_count        = 32'h7FFF_FFFE;
    for (int word = 0; word < GLOBAL_WORDS; word++) begin
      access_t a = classify(16'(word * 4));
      addr = 16'(word * 4);
      data = $urandom;
      if (a.kind == KIND_TABLE) continue;
      if (!a.writable)
        write_expect(addr, data, 4'hF, SLVERR, $urandom_range(0, 2), $urandom_range(0, 3));
      if (a.readable) read_expect(addr, expected_global(word), OKAY);
      else read_expect(addr, 32'd0, SLVERR);
    end
    // whole map outside the channel blocks
    for (int word = GLOBAL_WORDS; word < 'h1000; word += 1 + $urandom_range(0, 6)) begin
      access_t a;
      addr = 16'(word * 4);
      a = classify(addr);
      if (a.kind == KIND_PATTERN || a.kind == KIND_CHANNEL) continue;
      if (a.kind == KIND_RATE) begin
        read_expect(addr, rate_bank[word-'h0C00], OKAY);
      end else begin
        read_expect(addr, 32'd0, SLVERR);
      end
      write_expect(addr, $urandom, 4'(($urandom_range(0, 15))), SLVERR);
    end
    // first and last rate words and just past the last channel
    read_expect(16'h3000, rate_bank[0], OKAY);
    read_expect(16'(16'h3000 + 4 * (CHANNELS - 1)), rate_bank[CHANNELS-1], OKAY);
    read_expect(16'(16'h3000 + 4 * CHANNELS), 32'd0, SLVERR);
    read_expect(16'h3FFC, 32'd0, SLVERR);
    // set blocks are checked on their own, their unused words here
    for (int word = 'h2000; word < 'h4000; word += 1 + $urandom_range(0, 40)) begin
      addr = 16'(word * 4);
      if (classify(addr).kind == KIND_SET) continue;
      read_expect(addr, 32'd0, SLVERR);
      write_expect(addr, $urandom, 4'hF, SLVERR);
    end
    read_expect(16'hFFFC, 32'd0, SLVERR);
    write_expect(16'hFFFC, 32'd0, 4'hF, SLVERR);
    if (cfg_writes + cfg_reads + cfg_set_writes + cfg_set_reads != writes_before)
      fail("refused access reached the configuration bus");
    if (pattern_requests != pattern_before) fail("refused access reached the pattern port");
    if (table_requests != table_before) fail("refused access reached the table port");
    for (int word = 0; word < GLOBAL_WORDS; word++) begin
      access_t a = classify(16'(word * 4));
      if (a.readable && a.kind == KIND_GLOBAL)
        read_expect(16'(word * 4), expected_global(word), OKAY);
    end
    check_wires();
    learn_collecting     = 1'b0;
    learn_settled        = 1'b0;
    learn_status_channel = '0;
    learn_status_orbit   = '0;
    install_count        = '0;
    discard_count        = '0;
    synchronized         = 1'b0;
    all_lanes_locked     = 1'b0;
    commit_pending       = 1'b0;
    pattern_busy         = 1'b0;
  endtask

  // read-write registers with random data, strobes and channel order
  task automatic test_read_write();
    int words[$] = '{4, 16, 17, 18, 19, 20, 21, 22, 23, 24, 25, 26, 28, 32, 34, 35, 36};
    for (int w = WORD_LEARN_MASK; w < WORD_LEARN_MASK + 8; w++) words.push_back(w);
    for (int round = 0; round < 12; round++) begin
      foreach (words[i]) begin
        int word = words[i];
        logic [3:0] strb = (round < 2) ? 4'hF : 4'($urandom_range(0, 15));
        write_expect(16'(word * 4), $urandom, strb, OKAY, round % 3, $urandom_range(0, 4));
        read_expect(16'(word * 4), expected_global(word), OKAY);
      end
      check_wires();
    end
    // each single strobe on its own
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) begin
        write_expect(16'(words[i] * 4), 32'hFFFF_FFFF, 4'(1 << b), OKAY);
        read_expect(16'(words[i] * 4), expected_global(words[i]), OKAY);
        write_expect(16'(words[i] * 4), 32'h0000_0000, 4'(1 << b), OKAY);
        read_expect(16'(words[i] * 4), expected_global(words[i]), OKAY);
      end
    end
    write_expect(16'h0010, 32'd0, 4'hF, OKAY);
    write_expect(TABLE_ADDR, 32'd0, 4'hF, OKAY);
    check_wires();
  endtask

  // address before data, data before address, and a long gap
  task automatic test_channel_order();
    for (int gap = 0; gap < 8; gap++) begin
      for (int order = 0; order < 3; order++) begin
        write_expect(16'h0044, $urandom, 4'hF, OKAY, order, gap);
        read_expect(16'h0044, expected_global(17), OKAY);
      end
    end
    write_expect(16'h0048, 32'h1234, 4'h3, OKAY, 1, 40);
    write_expect(16'h004C, 32'h89AB_CDEF, 4'hF, OKAY, 2, 40);
    read_expect(16'h0048, expected_global(18), OKAY);
    read_expect(16'h004C, expected_global(19), OKAY);
    check_wires();
  endtask

  // COMMIT and COMMAND pulses, and the COMMIT read-back of eb_timing state
  task automatic test_commands();
    for (int i = 0; i < 20; i++) begin
      write_expect(16'h0014, $urandom, 4'($urandom_range(0, 15)), OKAY);
      write_expect(16'h0004, $urandom, 4'($urandom_range(0, 15)), OKAY);
    end
    write_expect(16'h0014, 32'h1F, 4'h1, OKAY);
    write_expect(16'h0004, 32'h1, 4'h1, OKAY);
    for (int i = 0; i < 8; i++) begin
      {pattern_busy, commit_holdoff, commit_pending} = 3'(i);
      read_expect(16'h0004, 32'(i), OKAY);
    end
    {pattern_busy, commit_holdoff, commit_pending} = 3'd0;
    read_expect(16'h0014, 32'd0, SLVERR);
  endtask

  // A pulse or increment lands exactly in the cycle of a STICKY or COMMAND
  // write handshake when the write of addr is about to be taken.
  logic collide_enable = 1'b0;
  logic collide_discard = 1'b0;
  logic [15:0] collide_addr;

  always @(negedge clk) begin
    #1;
    if (collide_enable && awvalid && wvalid && awready && awaddr == collide_addr) begin
      {data_lost, accept_lost, overflow, crossing_error, phase_error} = 5'h1F;
      event_sent = 1'b1;
      learn_discard = collide_discard;
    end else if (collide_enable) begin
      {data_lost, accept_lost, overflow, crossing_error, phase_error} = 5'h00;
      event_sent = 1'b0;
      learn_discard = 1'b0;
    end
  end

  task automatic pulse_inputs(logic [4:0] sticky_bits, int count);
    for (int i = 0; i < count; i++) begin
      {data_lost, accept_lost, overflow, crossing_error, phase_error} = sticky_bits;
      event_sent = sticky_bits[0];
      @(negedge clk);
      {data_lost, accept_lost, overflow, crossing_error, phase_error} = 5'h00;
      event_sent = 1'b0;
      wait_cycles($urandom_range(0, 2));
    end
  endtask

  task automatic test_sticky_and_counters();
    // each flag alone, with and without its interrupt enable
    for (int b = 0; b < 5; b++) begin
      pulse_inputs(5'(1 << b), 1);
      wait_cycles(2);
      read_expect(16'h000C, expected_global(3), OKAY);
      write_expect(16'h0010, 32'(1 << b), 4'h1, OKAY);
      wait_cycles(3);
      if (irq !== 1'b1) fail($sformatf("irq low with sticky bit %0d enabled", b));
      write_expect(16'h000C, 32'(1 << b), 4'h0, OKAY);
      read_expect(16'h000C, expected_global(3), OKAY);
      write_expect(16'h000C, 32'(1 << b), 4'h1, OKAY);
      read_expect(16'h000C, expected_global(3), OKAY);
      wait_cycles(3);
      if (irq !== 1'b0) fail($sformatf("irq high after clearing sticky bit %0d", b));
    end
    // level summaries are read-only and raise irq while enabled
    write_expect(16'h0010, 32'h7F, 4'h1, OKAY);
    any_lane_error = 1'b1;
    wait_cycles(2);
    read_expect(16'h000C, expected_global(3), OKAY);
    write_expect(16'h000C, 32'h7F, 4'hF, OKAY);
    read_expect(16'h000C, 32'h20, OKAY);
    any_lane_error = 1'b0;
    any_channel_error = 1'b1;
    wait_cycles(2);
    read_expect(16'h000C, 32'h40, OKAY);
    any_channel_error = 1'b0;
    wait_cycles(2);

    // counters, from a clear
    write_expect(16'h0014, 32'h10, 4'h1, OKAY);
    read_expect(16'h0028, 32'd0, OKAY);
    pulse_inputs(5'b10100, 7);
    pulse_inputs(5'b00001, 5);
    pulse_inputs(5'b10101, 3);
    pulse_inputs(5'b01000, 4);
    read_expect(16'h0020, expected_global(8), OKAY);
    read_expect(16'h0024, expected_global(9), OKAY);
    read_expect(16'h0028, expected_global(10), OKAY);
    read_expect(16'h002C, expected_global(11), OKAY);
    if (model_overflow_count != 10 || model_data_lost_count != 10 || model_event_count != 8 ||
        model_lost_count != 4)
      fail("counter model out of step with the pulses sent");

    // a clear in the cycle of a new pulse leaves the flag set
    collide_addr   = 16'h000C;
    collide_enable = 1'b1;
    write_expect(16'h000C, 32'h1F, 4'h1, OKAY);
    collide_enable = 1'b0;
    wait_cycles(2);
    read_expect(16'h000C, 32'h1F, OKAY);
    write_expect(16'h000C, 32'h1F, 4'h1, OKAY);
    read_expect(16'h000C, 32'h00, OKAY);

    // a counter clear in the cycle of an increment leaves zero
    collide_addr   = 16'h0014;
    collide_enable = 1'b1;
    write_expect(16'h0014, 32'h10, 4'h1, OKAY);
    collide_enable = 1'b0;
    wait_cycles(2);
    read_expect(16'h0020, 32'd0, OKAY);
    read_expect(16'h0024, 32'd0, OKAY);
    read_expect(16'h0028, 32'd0, OKAY);
    read_expect(16'h000C, expected_global(3), OKAY);
    write_expect(16'h000C, 32'h1F, 4'h1, OKAY);
    write_expect(16'h0010, 32'h00, 4'h1, OKAY);
    wait_cycles(2);
  endtask

  // LEARN_CONFIG and LEARN_MASK as the engine sees them, LEARN_STATUS and the
  // two counters as it drives them
  task automatic test_learning_registers();
    write_expect(16'h0070, 32'hFFFF_FFFF, 4'hF, OKAY);
    read_expect(16'h0070, 32'h0000_0F01, OKAY);
    check_wires();
    write_expect(16'h0070, 32'h0000_0D00, 4'h2, OKAY);
    read_expect(16'h0070, 32'h0000_0D01, OKAY);
    write_expect(16'h0070, 32'h0000_0000, 4'h1, OKAY);
    read_expect(16'h0070, 32'h0000_0D00, OKAY);
    check_wires();

    // every mask bit set, then the bits beyond the build read 0
    for (int w = WORD_LEARN_MASK; w < WORD_LEARN_MASK + 8; w++) begin
      write_expect(16'(4 * w), 32'hFFFF_FFFF, 4'hF, OKAY);
      read_expect(16'(4 * w), learn_mask_bits(w), OKAY);
    end
    check_wires();
    if (learn_mask !== {CHANNELS{1'b1}}) fail("learn_mask not all set");
    if (CHANNELS == 240) read_expect(16'h00BC, 32'h0000_FFFF, OKAY);
    if (CHANNELS == 60) begin
      read_expect(16'h00A4, 32'h0FFF_FFFF, OKAY);
      read_expect(16'h00A8, 32'h0000_0000, OKAY);
    end
    for (int w = WORD_LEARN_MASK; w < WORD_LEARN_MASK + 8; w++) begin
      write_expect(16'(4 * w), 32'd0, 4'hF, OKAY);
      read_expect(16'(4 * w), 32'd0, OKAY);
    end
    if (learn_mask !== '0) fail("learn_mask not clear");

    // one bit at a time reaches its channel
    for (int i = 0; i < 24; i++) begin
      int g = (i < 2) ? i * (CHANNELS - 1) : $urandom_range(0, CHANNELS - 1);
      write_expect(16'(4 * (WORD_LEARN_MASK + g / 32)), 32'(1) << (g % 32), 4'hF, OKAY);
      check_wires();
      if (learn_mask[g] !== 1'b1) fail($sformatf("mask bit of channel %0d not set", g));
      write_expect(16'(4 * (WORD_LEARN_MASK + g / 32)), 32'd0, 4'hF, OKAY);
    end

    // status and counters follow the engine and refuse writes
    for (int i = 0; i < 16; i++) begin
      {learn_settled, learn_collecting, learn_installing} = 3'(i);
      learn_status_channel                                = 8'($urandom);
      learn_status_orbit                                  = 12'($urandom);
      install_count                                       = $urandom;
      discard_count                                       = $urandom;
      for (int w = WORD_LEARN_STATUS; w <= WORD_DISCARD_COUNT; w++) begin
        write_expect(16'(4 * w), $urandom, 4'hF, SLVERR);
        read_expect(16'(4 * w), expected_global(w), OKAY);
      end
    end
    learn_collecting = 1'b1;
    learn_installing = 1'b0;
    learn_settled = 1'b0;
    learn_status_channel = 8'd239;
    learn_status_orbit = 12'd4095;
    read_expect(16'h0074, 32'h0FFF_EF01, OKAY);
    learn_settled = 1'b1;
    read_expect(16'h0074, 32'h0FFF_EF05, OKAY);
    learn_collecting = 1'b0;
    {learn_status_channel, learn_status_orbit} = '0;
    read_expect(16'h0074, 32'h0000_0004, OKAY);
    {learn_settled, learn_collecting, learn_installing, learn_status_channel, learn_status_orbit} = '0;
    install_count = '0;
    discard_count = '0;
    write_expect(16'h0070, 32'd0, 4'hF, OKAY);
    check_wires();
  endtask

  // STICKY bit 7 from learn_discard, its interrupt and its clear
  task automatic test_discard_sticky();
    @(negedge clk);
    learn_discard = 1'b1;
    @(negedge clk);
    learn_discard = 1'b0;
    wait_cycles(2);
    read_expect(16'h000C, 32'h0000_0080, OKAY);
    if (irq !== 1'b0) fail("irq high with bit 7 not enabled");
    write_expect(16'h0010, 32'h0000_0080, 4'h1, OKAY);
    read_expect(16'h0010, 32'h0000_0080, OKAY);
    wait_cycles(3);
    if (irq !== 1'b1) fail("irq low with sticky bit 7 enabled");
    write_expect(16'h000C, 32'h0000_007F, 4'h1, OKAY);
    read_expect(16'h000C, 32'h0000_0080, OKAY);
    write_expect(16'h000C, 32'h0000_0080, 4'h2, OKAY);
    read_expect(16'h000C, 32'h0000_0080, OKAY);
    write_expect(16'h000C, 32'h0000_0080, 4'h1, OKAY);
    read_expect(16'h000C, 32'h0000_0000, OKAY);
    wait_cycles(3);
    if (irq !== 1'b0) fail("irq high after clearing sticky bit 7");

    // a clear in the cycle of a new discard leaves the flag set
    collide_addr    = 16'h000C;
    collide_discard = 1'b1;
    collide_enable  = 1'b1;
    write_expect(16'h000C, 32'h0000_009F, 4'h1, OKAY);
    collide_enable  = 1'b0;
    collide_discard = 1'b0;
    wait_cycles(2);
    read_expect(16'h000C, 32'h0000_009F, OKAY);
    write_expect(16'h000C, 32'h0000_009F, 4'h1, OKAY);
    read_expect(16'h000C, 32'h0000_0000, OKAY);
    write_expect(16'h0010, 32'd0, 4'hF, OKAY);
    wait_cycles(2);
  endtask

  // ---------------------------------------------------------------------
  // TABLE_DATA through the table port

  function automatic logic [31:0] table_addr_value(int g, int x, logic increment);
    return {increment, 7'd0, 8'(g), 4'd0, 12'(x)};
  endfunction

  function automatic logic [31:0] sign_extend(logic [12:0] value);
    return {{19{value[12]}}, value};
  endfunction

  task automatic table_point(int g, int x, logic increment);
    write_expect(TABLE_ADDR, table_addr_value(g, x, increment), 4'hF, OKAY);
  endtask

  task automatic check_table_request(string what, logic write, int g, int x, int requests_before);
    if (table_requests != requests_before + 1) begin
      fail($sformatf(
           "%s of (%0d, %0d) made %0d table requests", what, g, x, table_requests - requests_before
           ));
    end else if (table_seen_write !== write || int'(table_seen_slice) != g / 15 ||
                 int'(table_seen_channel) != g % 15 || int'(table_seen_crossing) != x) begin
      fail($sformatf(
           "%s of (%0d, %0d) went out as write %b slice %0d channel %0d crossing %0d",
           what,
           g,
           x,
           table_seen_write,
           table_seen_slice,
           table_seen_channel,
           table_seen_crossing
           ));
    end
  endtask

  // strobe 0 covers bits 7:0 and strobe 1 bits 12:8
  task automatic table_write_check(int g, int x, logic [31:0] data, logic [3:0] strb);
    logic [12:0] mask = {{5{strb[1]}}, {8{strb[0]}}};
    logic [12:0] expected = (table_entry_g(g, x) & ~mask) | (data[12:0] & mask);
    int requests = table_requests;
    write_expect(TABLE_DATA, data, strb, OKAY, $urandom_range(0, 2), $urandom_range(0, 3));
    check_table_request("write", 1'b1, g, x, requests);
    if (table_seen_wmask !== mask || table_seen_wdata !== data[12:0])
      fail($sformatf(
           "write of 0x%08x strobes %b sent data 0x%04x mask 0x%04x",
           data,
           strb,
           table_seen_wdata,
           table_seen_wmask
           ));
    if (table_entry_g(g, x) !== expected)
      fail($sformatf(
           "entry (%0d, %0d) is 0x%04x after the write, expected 0x%04x",
           g,
           x,
           table_entry_g(
               g, x
           ),
           expected
           ));
  endtask

  task automatic table_read_check(int g, int x);
    logic [12:0] entry = table_entry_g(g, x);
    int requests = table_requests;
    read_expect(TABLE_DATA, sign_extend(entry), OKAY);
    check_table_request("read", 1'b0, g, x, requests);
  endtask

  task automatic test_table();
    int g_list[$] = '{0, 1, 14, 15, 16, 29, 30, 44, 45, CHANNELS - 15, CHANNELS - 1};
    logic [12:0] values[$] = '{
        13'h0000,
        13'h0001,
        13'h07FF,
        13'h0800,
        13'h0FFF,
        13'h1000,
        13'h1001,
        13'h1FFF
    };
    logic [31:0] extended[$] = '{
        32'h0000_0000,
        32'h0000_0001,
        32'h0000_07FF,
        32'h0000_0800,
        32'h0000_0FFF,
        32'hFFFF_F000,
        32'hFFFF_F001,
        32'hFFFF_FFFF
    };
    int requests;
    int g;
    int x;

    // reset value of TABLE_ADDR, and slice boundaries with no step
    read_expect(TABLE_ADDR, 32'd0, OKAY);
    foreach (g_list[i]) begin
      g = g_list[i];
      x = (i == 0) ? 0 : (i == 1) ? 4095 : $urandom_range(0, 4095);
      table_point(g, x, 1'b0);
      table_read_check(g, x);
      table_write_check(g, x, $urandom, 4'hF);
      table_read_check(g, x);
      read_expect(TABLE_ADDR, table_addr_value(g, x, 1'b0), OKAY);
    end

    // every channel of the build
    for (g = 0; g < CHANNELS; g++) begin
      x = $urandom_range(0, 4095);
      table_point(g, x, 1'b0);
      table_write_check(g, x, $urandom, 4'hF);
      table_read_check(g, x);
    end

    // sign extension
    g = CHANNELS / 2;
    x = 77;
    table_point(g, x, 1'b0);
    foreach (values[i]) begin
      table_write_check(g, x, {19'h7_FFFF ^ 19'(i), values[i]}, 4'hF);
      read_expect(TABLE_DATA, extended[i], OKAY);
    end

    // every strobe pattern
    for (int strb = 0; strb < 16; strb++) begin
      g = $urandom_range(0, CHANNELS - 1);
      x = $urandom_range(0, 4095);
      table_point(g, x, 1'b0);
      table_write_check(g, x, $urandom, 4'(strb));
      table_read_check(g, x);
    end

    // x steps with every access and wraps, g stays
    g = CHANNELS - 1;
    table_point(g, 4093, 1'b1);
    for (int i = 0; i < 6; i++) begin
      x = (4093 + i) % 4096;
      if (i % 2 == 0) table_write_check(g, x, $urandom, 4'h3);
      else table_read_check(g, x);
      read_expect(TABLE_ADDR, table_addr_value(g, (x + 1) % 4096, 1'b1), OKAY);
    end
    table_point(3, 4095, 1'b1);
    table_read_check(3, 4095);
    table_read_check(3, 0);
    read_expect(TABLE_ADDR, table_addr_value(3, 1, 1'b1), OKAY);

    // channels the build does not have
    foreach (g_list[i]) begin
      if (i > 2) break;
      g = (i == 0) ? CHANNELS : (i == 1) ? CHANNELS + 1 : 255;
      table_point(g, 100, 1'b1);
      requests = table_requests;
      write_expect(TABLE_DATA, $urandom, 4'hF, SLVERR);
      read_expect(TABLE_DATA, 32'd0, SLVERR);
      if (table_requests != requests) fail($sformatf("access to channel %0d reached the port", g));
      read_expect(TABLE_ADDR, table_addr_value(g, 100, 1'b1), OKAY);
    end

    // fixed answer delays, shortest to longest
    foreach (g_list[i]) begin
      int delay = (i % 3 == 0) ? 1 : (i % 3 == 1) ? 2 : 24;
      table_delay_min = delay;
      table_delay_max = delay;
      g = g_list[i];
      x = $urandom_range(0, 4095);
      table_point(g, x, 1'b0);
      table_write_check(g, x, $urandom, 4'hF);
      table_read_check(g, x);
    end
    table_delay_min = 1;
    table_delay_max = 24;

    // a write and a read of one entry at once: the read sees one of the two
    for (int i = 0; i < 30; i++) begin
      logic [12:0] old_value;
      logic [31:0] data;
      logic [31:0] read_data;
      logic [ 1:0] resp;
      g = $urandom_range(0, CHANNELS - 1);
      x = $urandom_range(0, 4095);
      data = $urandom;
      table_point(g, x, 1'b0);
      old_value = table_entry_g(g, x);
      fork
        write_expect(TABLE_DATA, data, 4'hF, OKAY, $urandom_range(0, 2), $urandom_range(0, 3));
        begin
          wait_cycles($urandom_range(0, 3));
          axi_read(TABLE_DATA, read_data, resp);
        end
      join
      if (resp !== OKAY || (read_data !== sign_extend(
              old_value
          ) && read_data !== sign_extend(
              data[12:0]
          )))
        fail($sformatf("read of (%0d, %0d) beside its write gave %b 0x%08x", g, x, resp, read_data
             ));
      if (table_entry_g(g, x) !== data[12:0]) fail("write beside a read lost");
    end

    // the same with stepping: each access takes its own x
    g = 7;
    x = 1000;
    table_point(g, x, 1'b1);
    for (int i = 0; i < 10; i++) begin
      logic [31:0] read_data;
      logic [ 1:0] resp;
      fork
        write_expect(TABLE_DATA, $urandom, 4'hF, OKAY);
        axi_read(TABLE_DATA, read_data, resp);
      join
      if (resp !== OKAY) fail("stepping read beside a write refused");
    end
    read_expect(TABLE_ADDR, table_addr_value(g, x + 20, 1'b1), OKAY);

    // other registers beside a table access, and no hold-off for TABLE_DATA
    table_delay_min = 24;
    table_delay_max = 24;
    g = 100 % CHANNELS;
    x = 5;
    table_point(g, x, 1'b0);
    fork
      table_write_check(g, x, $urandom, 4'hF);
      begin
        wait_cycles(3);
        read_expect(16'h0044, expected_global(17), OKAY);
      end
    join
    fork
      table_read_check(g, x);
      begin
        wait_cycles(3);
        write_expect(16'h0048, $urandom, 4'hF, OKAY);
      end
    join
    read_expect(16'h0048, expected_global(18), OKAY);
    commit_holdoff = 1'b1;
    table_write_check(g, x, $urandom, 4'hF);
    table_read_check(g, x);
    commit_holdoff  = 1'b0;
    table_delay_min = 1;
    table_delay_max = 24;
    table_point(0, 0, 1'b0);
    check_wires();
    $display("TABLE_DATA responses at most %0d cycles after a write handshake, %0d after a read",
             table_write_worst, table_read_worst);
  endtask

  // cycles of the last AR handshake of a TABLE_DATA read, of its R handshake
  // and of the last TABLE_ADDR write handshake
  int   table_data_ar_cycle = -1;
  int   table_data_r_cycle = -1;
  int   table_addr_write_cycle = -1;
  logic table_data_reading = 1'b0;

  always @(posedge clk) begin
    if (arvalid && arready) table_data_reading = (araddr == TABLE_DATA);
    if (arvalid && arready && araddr == TABLE_DATA) table_data_ar_cycle = cycle;
    if (rvalid && rready && table_data_reading) table_data_r_cycle = cycle;
    if (write_handshake && awaddr == TABLE_ADDR) table_addr_write_cycle = cycle;
  end

  // A TABLE_ADDR write whose handshake comes after the AR handshake of a
  // TABLE_DATA read, while the read waits: the read and its step of x come
  // first, so the written address stands as written, and a write with some
  // byte strobes merges with the address as the read left it. A write whose
  // handshake comes first is used by the read and stepped by it. In the
  // cycle of the AR handshake either order holds, if the read and x agree.
  task automatic test_table_addr_meets_read();
    logic [31:0] start_list[$] = '{
        32'h000A_0AEF,
        32'h800A_0AEF,
        32'h800A_0AEF,
        32'h800A_0AEF,
        32'h800A_0AEF,
        32'h800A_0AEF,
        32'h800A_0FFF,
        32'h800A_0AEF,
        32'h80FF_0AEF
    };
    logic [31:0] data_list[$] = '{
        32'h802E_0567,
        32'h802E_0567,
        32'h002E_0567,
        32'h002E_0567,
        32'h002E_0567,
        32'h002E_0567,
        32'h0000_FF00,
        32'h80FF_0567,
        32'h802E_0567
    };
    logic [3:0] strb_list[$] = '{4'hF, 4'hF, 4'hF, 4'h8, 4'h1, 4'h4, 4'h2, 4'hF, 4'hF};
    int delays[2] = '{24, 3};
    int met = 0;
    int met_first = 1000;
    int met_last = -1;
    foreach (delays[d]) begin
      table_delay_min = delays[d];
      table_delay_max = delays[d];
      foreach (start_list[c]) begin
        for (int s = -4; s <= 30; s++) begin
          logic [31:0] start_addr = start_list[c];
          logic [31:0] data = data_list[c];
          logic [3:0] strb = strb_list[c];
          logic [31:0] read_data;
          logic [31:0] addr_after;
          logic [1:0] read_resp;
          logic [1:0] resp;
          logic [31:0] first_addr[2];
          logic [31:0] first_read[2];
          logic [1:0] first_resp[2];
          logic [31:0] first_after[2];
          bit order_ok[2];
          int k;
          // order 0: the read and its step first; 1: the write first
          first_addr[0] = start_addr;
          first_after[0] = merge(table_addr_stepped(start_addr), data, strb) &
              global_mask(WORD_TABLE_ADDR);
          first_addr[1] = merge(start_addr, data, strb) & global_mask(WORD_TABLE_ADDR);
          first_after[1] = table_addr_stepped(first_addr[1]);
          for (int o = 0; o < 2; o++) begin
            int g = int'(first_addr[o][23:16]);
            first_resp[o] = (g < CHANNELS) ? OKAY : SLVERR;
            first_read[o] = (g < CHANNELS) ?
                sign_extend(table_entry_g(g, int'(first_addr[o][11:0]))) : 32'd0;
          end
          write_expect(TABLE_ADDR, start_addr, 4'hF, OKAY);
          fork
            begin
              if (s < 0) wait_cycles(-s);
              axi_read(TABLE_DATA, read_data, read_resp);
            end
            begin
              if (s > 0) wait_cycles(s);
              write_expect(TABLE_ADDR, data, strb, OKAY);
            end
          join
          k = table_addr_write_cycle - table_data_ar_cycle;
          if (k > 0 && table_addr_write_cycle < table_data_r_cycle) begin
            met++;
            if (k < met_first) met_first = k;
            if (k > met_last) met_last = k;
          end
          axi_read(TABLE_ADDR, addr_after, resp);
          if (resp !== OKAY) fail("TABLE_ADDR read refused");
          for (int o = 0; o < 2; o++) begin
            order_ok[o] = (read_resp === first_resp[o]) && (read_data === first_read[o]) &&
                (addr_after === first_after[o]);
          end
          if (!((k > 0) ? order_ok[0] : (k < 0) ? order_ok[1] : (order_ok[0] || order_ok[1])))
            fail($sformatf(
                 {
                   "TABLE_ADDR 0x%08x, write of 0x%08x strobes %b taken %0d cycles after the AR ",
                   "of a TABLE_DATA read (answer delay %0d): the read gave %b 0x%08x and TABLE_ADDR ",
                   "then reads 0x%08x; read first: %b 0x%08x and 0x%08x, write first: %b 0x%08x ",
                   "and 0x%08x"
                 },
                 start_addr,
                 data,
                 strb,
                 k,
                 delays[d],
                 read_resp,
                 read_data,
                 addr_after,
                 first_resp[0],
                 first_read[0],
                 first_after[0],
                 first_resp[1],
                 first_read[1],
                 first_after[1]
                 ));
        end
      end
    end
    table_delay_min = 1;
    table_delay_max = 24;
    if (met < 100) fail($sformatf("only %0d TABLE_ADDR writes met a waiting TABLE_DATA read", met));
    $display(
        "TABLE_ADDR writes met by a waiting TABLE_DATA read: %0d, %0d to %0d cycles after its AR",
        met, met_first, met_last);
    table_point(0, 0, 1'b0);
    read_expect(TABLE_ADDR, expected_global(WORD_TABLE_ADDR), OKAY);
  endtask

  // held writes wait for the end of the hold-off, live ones do not
  task automatic test_holdoff();
    logic [15:0] held_addresses[$];
    logic [15:0] live_addresses[$];
    int start;
    int channel_base;
    channel_base = 'h4000 + 'h400 * (NUM_SLICES - 1) + 'h40 * 3;
    held_addresses = '{
        16'h0004,
        16'h0040,
        16'h0044,
        16'h0048,
        16'h004C,
        16'h0050,
        16'h0054,
        16'h0058,
        16'h005C,
        16'h0060,
        16'h0064,
        16'h0068,
        16'h0088,
        16'h0090,
        16'h1000,
        16'h11FC
    };
    for (int w = 0; w <= 14; w++)
      if (w != 3 && w != 4) held_addresses.push_back(16'(channel_base + 4 * w));
    for (int k = 1; k <= 3; k++)
      for (int w = 0; w <= 2; w++)
        held_addresses.push_back(16'(channel_base + SET_BASE - 'h4000 + 'h10 * k + 4 * w));
    live_addresses = '{16'h000C, 16'h0010, 16'h0014, 16'h0070, TABLE_ADDR, 16'h00A0, 16'h00BC};
    live_addresses.push_back(16'(channel_base + 4 * 15));
    live_addresses.push_back(16'('h4000 + 'h3C0 + 4 * 2));
    live_addresses.push_back(16'('h4000 + 'h3C0 + 4 * 4));
    live_addresses.push_back(16'('h4000 + 'h3C0 + 4 * 6));
    live_addresses.push_back(16'('h4000 + 'h3C0 + 4 * 7));

    foreach (held_addresses[i]) begin
      logic [15:0] addr = held_addresses[i];
      logic [31:0] data = (addr == 16'h0004) ? 32'h0 : $urandom;
      int cfg_before = cfg_writes + cfg_set_writes;
      int pattern_before = pattern_requests;
      int hold = 20 + $urandom_range(0, 30);
      int held_seen = held_writes_in_holdoff;
      @(negedge clk);
      commit_holdoff = 1'b1;
      start = cycle;
      fork
        write_expect(addr, data, 4'hF, OKAY, $urandom_range(0, 2), $urandom_range(0, 3));
        begin
          wait_cycles(hold);
          if (held_writes_in_holdoff != held_seen)
            fail($sformatf("held write 0x%04x taken during the hold-off", addr));
          if (cfg_writes + cfg_set_writes != cfg_before || pattern_requests != pattern_before)
            fail($sformatf("held write 0x%04x left the block during the hold-off", addr));
          // reads go on during the hold-off
          if (addr < 16'h0100) read_expect(addr, expected_global(int'(addr[15:2])), OKAY);
          commit_holdoff = 1'b0;
        end
      join
      if (cycle - start < hold) fail($sformatf("held write 0x%04x finished early", addr));
      if (addr < 16'h0100) read_expect(addr, expected_global(int'(addr[15:2])), OKAY);
      else if (addr >= 16'h4000 && cfg_last_wdata !== data)
        fail("held channel write lost its data");
    end
    check_wires();

    commit_holdoff = 1'b1;
    foreach (live_addresses[i]) begin
      start = cycle;
      write_expect(live_addresses[i], (live_addresses[i] < 16'h0100) ? 32'h0 : $urandom, 4'hF,
                   OKAY);
      if (cycle - start > 12) fail($sformatf("live write 0x%04x was held", live_addresses[i]));
    end
    commit_holdoff = 1'b0;
    if (held_writes_in_holdoff != 0) fail("a held write was taken during the hold-off");
  endtask

  // a read and a write in the same cycle, on other and on the same address
  task automatic test_read_with_write();
    logic [31:0] old_value;
    logic [31:0] data;
    logic [ 1:0] resp;
    for (int i = 0; i < 20; i++) begin
      logic [15:0] write_addr = 16'(4 * (16 + $urandom_range(0, 10)));
      logic [15:0] read_addr = (i % 2 == 1) ? write_addr : 16'(4 * (16 + $urandom_range(0, 10)));
      old_value = expected_global(int'(read_addr[15:2]));
      fork
        write_expect(write_addr, $urandom, 4'hF, OKAY);
        axi_read(read_addr, data, resp);
      join
      if (resp !== OKAY) fail("read beside a write refused");
      if (read_addr != write_addr && data !== old_value)
        fail($sformatf("read 0x%04x beside a write gave 0x%08x", read_addr, data));
      if (read_addr == write_addr && data !== old_value && data !== expected_global(
              int'(read_addr[15:2])
          ))
        fail($sformatf("read 0x%04x during its write gave 0x%08x", read_addr, data));
    end
    check_wires();
  endtask

  // every word of the channel and lane blocks through the 3-cycle responder
  task automatic test_channel_blocks();
    logic [31:0] expected_store[int];
    for (int s = 0; s < 16; s++) begin
      for (int slot = 0; slot < 16; slot++) begin
        for (int w = 0; w < 16; w++) begin
          logic [15:0] addr = 16'('h4000 + 'h400 * s + 16'h40 * slot + 4 * w);
          logic [11:0] bus = {4'(s), 4'(slot), 4'(w)};
          access_t a = classify(addr);
          int writes_before = cfg_writes;
          int reads_before = cfg_reads;
          logic [31:0] data = $urandom;
          logic [3:0] strb = 4'($urandom_range(0, 15));
          if (a.readable && a.kind == KIND_CHANNEL) read_expect(addr, cfg_store[bus], OKAY);
          else read_expect(addr, 32'd0, SLVERR);
          if (a.writable && a.kind == KIND_CHANNEL) begin
            logic [31:0] merged = merge(cfg_store[bus], data, strb);
            write_expect(addr, data, strb, OKAY, $urandom_range(0, 2), $urandom_range(0, 2));
            if (cfg_writes != writes_before + 1)
              fail($sformatf("write 0x%04x made %0d bus writes", addr, cfg_writes - writes_before));
            else if (cfg_last_addr !== bus || cfg_last_wdata !== data || cfg_last_wstrb !== strb)
              fail($sformatf(
                   "write 0x%04x went out as %03x %08x %x",
                   addr,
                   cfg_last_addr,
                   cfg_last_wdata,
                   cfg_last_wstrb
                   ));
            if (a.readable) read_expect(addr, merged, OKAY);
          end else begin
            write_expect(addr, data, strb, SLVERR);
            if (cfg_writes != writes_before)
              fail($sformatf("refused write 0x%04x reached the bus", addr));
          end
          if (!(a.readable && a.kind == KIND_CHANNEL) && cfg_reads != reads_before)
            fail($sformatf("refused read 0x%04x reached the bus", addr));
        end
      end
    end
    // channel reads racing channel writes for the bus
    for (int i = 0; i < 40; i++) begin
      logic [15:0] write_addr = 16'('h4000 + 'h400 * $urandom_range(
          0, NUM_SLICES - 1
      ) + 16'h40 * $urandom_range(
          0, 14
      ) + 4 * $urandom_range(
          5, 13
      ));
      logic [15:0] read_addr = 16'('h4000 + 'h400 * $urandom_range(
          0, NUM_SLICES - 1
      ) + 16'h40 * $urandom_range(
          0, 14
      ) + 4 * $urandom_range(
          0, 4
      ));
      logic [11:0] read_bus = {read_addr[13:10], read_addr[9:6], read_addr[5:2]};
      logic [31:0] expected = cfg_store[read_bus];
      logic [31:0] data;
      logic [1:0] resp;
      if (write_addr[13:2] == read_addr[13:2]) continue;
      fork
        write_expect(write_addr, $urandom, 4'hF, OKAY);
        axi_read(read_addr, data, resp);
      join
      if (resp !== OKAY || data !== expected)
        fail($sformatf(
             "read 0x%04x beside a channel write gave %b 0x%08x, expected 0x%08x",
             read_addr,
             resp,
             data,
             expected
             ));
    end
  endtask

  // Every word of the coefficient-set blocks. A valid word goes out with
  // the set strobes and cfg_addr = {slice, channel, set, word}; set 0, word 3,
  // slot 15 and slices beyond the build answer SLVERR and reach no bus.
  task automatic test_set_blocks();
    int refused_set_zero = 0;
    int refused_word_three = 0;
    int refused_slot = 0;
    int refused_slice = 0;
    int accepted = 0;
    for (int s = 0; s < 16; s++) begin
      for (int c = 0; c < 16; c++) begin
        for (int k = 0; k < 4; k++) begin
          for (int w = 0; w < 4; w++) begin
            logic [15:0] addr = 16'(SET_BASE + 'h400 * s + 'h40 * c + 'h10 * k + 4 * w);
            logic [11:0] bus = {4'(s), 4'(c), 2'(k), 2'(w)};
            bit valid = (s < NUM_SLICES) && (c != 15) && (k != 0) && (w != 3);
            int writes_before = cfg_writes;
            int reads_before = cfg_reads;
            int set_writes_before = cfg_set_writes;
            int set_reads_before = cfg_set_reads;
            logic [31:0] data = $urandom;
            logic [3:0] strb = 4'($urandom_range(0, 15));
            if (valid) begin
              logic [31:0] merged = merge(cfg_set_store[bus], data, strb);
              accepted++;
              read_expect(addr, cfg_set_store[bus], OKAY);
              if (cfg_set_reads != set_reads_before + 1 || cfg_reads != reads_before)
                fail($sformatf(
                     "read 0x%04x made %0d set reads and %0d channel reads",
                     addr,
                     cfg_set_reads - set_reads_before,
                     cfg_reads - reads_before
                     ));
              write_expect(addr, data, strb, OKAY, $urandom_range(0, 2), $urandom_range(0, 2));
              if (cfg_set_writes != set_writes_before + 1 || cfg_writes != writes_before)
                fail($sformatf(
                     "write 0x%04x made %0d set writes and %0d channel writes",
                     addr,
                     cfg_set_writes - set_writes_before,
                     cfg_writes - writes_before
                     ));
              else if (!cfg_last_set || cfg_last_addr !== bus || cfg_last_wdata !== data ||
                       cfg_last_wstrb !== strb)
                fail($sformatf(
                     "write 0x%04x went out as %03x %08x %x, expected %03x %08x %x",
                     addr,
                     cfg_last_addr,
                     cfg_last_wdata,
                     cfg_last_wstrb,
                     bus,
                     data,
                     strb
                     ));
              read_expect(addr, merged, OKAY);
            end else begin
              if (s >= NUM_SLICES) refused_slice++;
              else if (c == 15) refused_slot++;
              else if (k == 0) refused_set_zero++;
              else refused_word_three++;
              read_expect(addr, 32'd0, SLVERR);
              write_expect(addr, data, strb, SLVERR);
              if (cfg_writes + cfg_reads + cfg_set_writes + cfg_set_reads !=
                  writes_before + reads_before + set_writes_before + set_reads_before)
                fail($sformatf("refused access 0x%04x reached the bus", addr));
            end
          end
        end
      end
    end
    if (accepted != 9 * 15 * NUM_SLICES || refused_set_zero == 0 || refused_word_three == 0 ||
        refused_slot == 0 || (NUM_SLICES < 16 && refused_slice == 0))
      fail($sformatf(
           "set blocks: %0d accepted, refused %0d set 0, %0d word 3, %0d slot 15, %0d slices",
           accepted,
           refused_set_zero,
           refused_word_three,
           refused_slot,
           refused_slice
           ));
    // just past the last slice of the full map
    read_expect(16'hC000, 32'd0, SLVERR);
    write_expect(16'hC010, 32'd1, 4'hF, SLVERR);

    // set and channel accesses racing for the bus, every pairing
    for (int i = 0; i < 60; i++) begin
      int s = $urandom_range(0, NUM_SLICES - 1);
      int c = $urandom_range(0, 14);
      int k = $urandom_range(1, 3);
      int w = $urandom_range(0, 2);
      logic [15:0] set_addr = 16'(SET_BASE + 'h400 * s + 'h40 * c + 'h10 * k + 4 * w);
      logic [11:0] set_bus = {4'(s), 4'(c), 2'(k), 2'(w)};
      logic [15:0] channel_addr = 16'('h4000 + 'h400 * $urandom_range(
          0, NUM_SLICES - 1
      ) + 'h40 * $urandom_range(
          0, 14
      ) + 4 * $urandom_range(
          5, 7
      ));
      logic [11:0] channel_bus = {channel_addr[13:10], channel_addr[9:6], channel_addr[5:2]};
      logic [15:0] other_set_addr = 16'(set_addr ^ 16'h0040);
      logic [11:0] other_set_bus = {other_set_addr[13:10], other_set_addr[9:6], 2'(k), 2'(w)};
      logic [31:0] value = $urandom;
      logic [31:0] data;
      logic [1:0] resp;
      logic [31:0] expected;
      case (i % 3)
        0: begin
          // set write beside a channel read
          expected = cfg_store[channel_bus];
          fork
            write_expect(set_addr, value, 4'hF, OKAY);
            axi_read(channel_addr, data, resp);
          join
        end
        1: begin
          // set read beside a channel write
          expected = cfg_set_store[set_bus];
          fork
            write_expect(channel_addr, value, 4'hF, OKAY);
            axi_read(set_addr, data, resp);
          join
        end
        default: begin
          // set read beside a write to another set word
          if ((c ^ 1) == 15) continue;
          expected = cfg_set_store[set_bus];
          fork
            write_expect(other_set_addr, value, 4'hF, OKAY);
            axi_read(set_addr, data, resp);
          join
          if (cfg_set_store[other_set_bus] !== value)
            fail($sformatf("set write 0x%04x beside a set read was lost", other_set_addr));
        end
      endcase
      if (resp !== OKAY || data !== expected)
        fail($sformatf(
             "racing access %0d gave %b 0x%08x, expected 0x%08x", i % 3, resp, data, expected));
    end
  endtask

  // bunch-pattern words, with ready low for random and for long stretches
  task automatic test_pattern();
    logic [31:0] expected[128];
    logic [31:0] data;
    logic [ 1:0] resp;
    foreach (expected[w]) expected[w] = pattern_store[w];
    pattern_ready_percent = 40;
    for (int i = 0; i < 200; i++) begin
      int w = $urandom_range(0, 127);
      logic [31:0] value = $urandom;
      logic [3:0] strb = 4'($urandom_range(0, 15));
      if ($urandom_range(0, 1) == 1) begin
        write_expect(16'(16'h1000 + 4 * w), value, strb, OKAY, $urandom_range(0, 2), $urandom_range(
                     0, 3));
        expected[w] = merge(expected[w], value, strb);
      end else begin
        read_expect(16'(16'h1000 + 4 * w), expected[w], OKAY);
      end
    end
    pattern_ready_percent = 100;

    // a write and a read waiting through a copy-back
    @(negedge clk);
    pattern_copy = 1'b1;
    fork
      begin
        int start = cycle;
        write_expect(16'h1010, 32'hCAFE_F00D, 4'hF, OKAY);
        expected[4] = 32'hCAFE_F00D;
        if (cycle - start < 60) fail("pattern write finished during the copy-back");
      end
      begin
        int start = cycle;
        read_expect(16'h1020, expected[8], OKAY);
        if (cycle - start < 60) fail("pattern read finished during the copy-back");
      end
      begin
        wait_cycles(60);
        if (awready_cycles_during_copy() != 0) fail("write ready during the copy-back");
        pattern_copy = 1'b0;
      end
    join
    for (int w = 0; w < 128; w++) read_expect(16'(16'h1000 + 4 * w), expected[w], OKAY);
    // a pattern read and write at once contend for the port
    for (int i = 0; i < 20; i++) begin
      int rw = $urandom_range(0, 127);
      int ww = (rw + 1 + $urandom_range(0, 125)) % 128;
      logic [31:0] value = $urandom;
      logic [31:0] expected_read = expected[rw];
      fork
        write_expect(16'(16'h1000 + 4 * ww), value, 4'hF, OKAY);
        axi_read(16'(16'h1000 + 4 * rw), data, resp);
      join
      expected[ww] = value;
      if (resp !== OKAY || data !== expected_read)
        fail($sformatf("pattern read %0d beside a write", rw));
    end
  endtask

  int copy_ready_count = 0;
  always @(posedge clk) if (pattern_copy && (awready || wready)) copy_ready_count++;
  function automatic int awready_cycles_during_copy();
    return copy_ready_count;
  endfunction

  // reset in each of the first cycles of a write and a read, then an access
  // in the first cycle after reset
  task automatic test_reset_in_transfer();
    for (int k = 0; k < 10; k++) begin
      logic [15:0] channel_addr = 16'('h4000 + 'h400 * (k % NUM_SLICES) + 4 * 5);
      // a VETO write and a channel read start together
      write_expect(16'h0044, 32'h7, 4'hF, OKAY);
      @(negedge clk);
      awaddr = (k % 2 == 1) ? 16'h0044 : channel_addr;
      wdata = 32'hD;
      wstrb = 4'hF;
      awvalid = 1'b1;
      wvalid = 1'b1;
      bready = (k >= 5);
      araddr = (k % 2 == 1) ? channel_addr : 16'h1000;
      arvalid = 1'b1;
      rready = (k >= 5);
      commit_holdoff = (k == 9);
      for (int c = 0; c < k; c++) begin
        @(negedge clk);
        if (aw_seen) awvalid = 1'b0;
        if (w_seen) wvalid = 1'b0;
        if (ar_seen) arvalid = 1'b0;
      end
      apply_reset(1 + k % 3);
      // first cycle after reset: a read and a write are presented at once
      araddr  = 16'h0044;
      arvalid = 1'b1;
      awaddr  = 16'h0048;
      wdata   = 32'(k);
      wstrb   = 4'hF;
      awvalid = 1'b1;
      wvalid  = 1'b1;
      bready  = 1'b1;
      rready  = 1'b1;
      @(negedge clk);
      if (!ar_seen) fail("read address not taken in the first cycle after reset");
      arvalid = 1'b0;
      while (!r_seen) @(negedge clk);
      rready = 1'b0;
      if (rresp_seen !== OKAY || rdata_seen !== 32'd2)
        fail($sformatf("first read after reset gave %b 0x%08x", rresp_seen, rdata_seen));
      while (!aw_seen) @(negedge clk);
      awvalid = 1'b0;
      wvalid  = 1'b0;
      while (!b_seen) @(negedge clk);
      bready = 1'b0;
      if (bresp_seen !== OKAY) fail("first write after reset refused");
      read_expect(16'h0048, 32'(k), OKAY);
      read_expect(16'h0044, 32'd2, OKAY);
      read_expect(channel_addr, cfg_store[{channel_addr[13:10], channel_addr[9:6], channel_addr[5:2]
                  }], OKAY);
      wait_cycles(4);
      if (bvalid || rvalid) fail("response left over from before the reset");
    end
    check_wires();
  endtask

  // rate meters against the model, read after gate ends
  task automatic wait_gate_end(int limit = 20_000);
    int ends = rate_gate_ends;
    int waited = 0;
    while (rate_gate_ends == ends) begin
      @(negedge clk);
      waited++;
      if (waited > limit) begin
        fail("no gate end");
        return;
      end
    end
    wait_cycles(24);
  endtask

  task automatic check_rates(int count, bit slot_zero = 0);
    int ends = rate_gate_ends;
    int start = cycle;
    int snapshot[];
    int channels[$];
    snapshot = rate_bank;
    if (count >= CHANNELS) for (int g = 0; g < CHANNELS; g++) channels.push_back(g);
    else begin
      channels = '{0, CHANNELS - 1};
      for (int i = 0; i < count; i++) channels.push_back($urandom_range(0, CHANNELS - 1));
      if (slot_zero) for (int s = 0; s < NUM_SLICES; s++) channels.push_back(15 * s);
    end
    foreach (channels[i]) read_expect(16'(16'h3000 + 4 * channels[i]), snapshot[channels[i]], OKAY);
    if (rate_gate_ends != ends)
      fail($sformatf(
           "rate read of %0d channels from cycle %0d spanned a gate end; the check is not valid",
           channels.size(),
           start
           ));
  endtask

  task automatic rate_commit(logic [31:0] config_word);
    write_expect(16'h0060, config_word, 4'hF, OKAY);
    @(negedge clk);
    commit_armed = 1'b1;
    while (commit_armed) @(negedge clk);
  endtask

  task automatic test_rate_meters();
    int nonzero;
    tag_valid = 1'b1;
    // defaults: threshold 1, gate 1 orbit
    et_low = 0;
    et_high = 3;
    wait_gate_end();
    wait_gate_end();
    check_rates(20);
    // threshold 500 around the edge, gate 3 orbits
    et_low  = 490;
    et_high = 510;
    rate_commit({16'd3, 6'd0, 10'd500});
    wait_gate_end();
    wait_gate_end();
    check_rates(40);
    // gate 0 acts as 1
    rate_commit({16'd0, 6'd0, 10'd500});
    wait_gate_end();
    check_rates(20);
    // a shadow write without a commit changes nothing
    write_expect(16'h0060, {16'd2, 6'd0, 10'd1000}, 4'hF, OKAY);
    wait_gate_end();
    check_rates(20);
    // crossings cut short, one of them straight after phase 0
    rate_commit({16'd2, 6'd0, 10'd495});
    for (int p = 0; p < 15; p += 7) begin
      @(negedge clk);
      jump_phase   = p;
      jump_request = 1'b1;
      while (jump_request) @(negedge clk);
      wait_gate_end();
      check_rates(20, 1);
      wait_gate_end();
      check_rates(20, 1);
    end
    // every channel once, with a gate long enough for all the reads
    rate_commit({16'd16, 6'd0, 10'd505});
    wait_gate_end();
    check_rates(CHANNELS);
    nonzero = 0;
    foreach (rate_bank[g]) if (rate_bank[g] != 0) nonzero++;
    if (nonzero < CHANNELS / 2) fail("rate test saw too few counts to mean anything");
    // invalid tags are not counted, and their orbit starts end no gate
    tag_valid = 1'b0;
    wait_cycles(4 * ORBIT_CROSSINGS * 15);
    tag_valid = 1'b1;
    wait_gate_end();
    check_rates(CHANNELS);
  endtask

  // Oversampled crossings: a mix of modes against the model, then a whole
  // gate in oversampled mode, after which every partner channel reads 0 and
  // most primaries do not.
  task automatic test_rate_oversampled();
    int nonzero;
    tag_valid = 1'b1;
    et_low = 490;
    et_high = 1023;
    mode_percent = 50;
    rate_commit({16'd16, 6'd0, 10'd500});
    wait_gate_end();
    check_rates(CHANNELS);
    mode_percent = 100;
    rate_commit({16'd12, 6'd0, 10'd500});
    wait_gate_end();
    wait_gate_end();
    check_rates(CHANNELS);
    nonzero = 0;
    for (int g = 0; g < CHANNELS; g++) begin
      if ((g / 15) % 2 == 1) read_expect(16'(16'h3000 + 4 * g), 32'd0, OKAY);
      else if (rate_bank[g] != 0) nonzero++;
    end
    if (nonzero < CHANNELS / 4) fail("oversampled rate test saw too few primary counts");
    $display("partner hits left out of the rate meters: %0d", partner_skips);
    if (partner_skips < 1000) fail("too few partner hits in oversampled crossings");
    mode_percent = 0;
  endtask

  // INPUT_MODE: one bit, reads back, cleared by reset
  task automatic test_input_mode();
    write_expect(INPUT_MODE, 32'hFFFF_FFFF, 4'hF, OKAY);
    read_expect(INPUT_MODE, 32'd1, OKAY);
    check_wires();
    if (input_mode !== 1'b1) fail("input_mode not set by a write of 1");
    write_expect(INPUT_MODE, 32'hFFFF_FFFE, 4'hF, OKAY);
    read_expect(INPUT_MODE, 32'd0, OKAY);
    write_expect(INPUT_MODE, 32'h0000_0001, 4'hE, OKAY);
    read_expect(INPUT_MODE, 32'd0, OKAY);
    write_expect(INPUT_MODE, 32'h0000_0001, 4'h1, OKAY);
    read_expect(INPUT_MODE, 32'd1, OKAY);
    apply_reset(2);
    @(negedge clk);
    if (input_mode !== 1'b0) fail("input_mode not cleared by reset");
    read_expect(INPUT_MODE, 32'd0, OKAY);
    check_wires();
  endtask

  // SEED_THRESHOLD: twelve bits, reads back, byte strobes, back to 0 at reset
  task automatic test_seed_threshold();
    read_expect(SEED_THRESHOLD, 32'd0, OKAY);
    write_expect(SEED_THRESHOLD, 32'hFFFF_FFFF, 4'hF, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0FFF, OKAY);
    check_wires();
    if (seed_threshold !== 12'hFFF) fail("seed_threshold not 4095 after a write of all ones");
    write_expect(SEED_THRESHOLD, 32'h1234_5A5A, 4'hF, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0A5A, OKAY);
    write_expect(SEED_THRESHOLD, 32'h0000_03C3, 4'h1, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0AC3, OKAY);
    write_expect(SEED_THRESHOLD, 32'h0000_0F00, 4'h2, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0FC3, OKAY);
    write_expect(SEED_THRESHOLD, 32'hFFFF_0000, 4'hC, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0FC3, OKAY);
    write_expect(SEED_THRESHOLD, 32'h0000_0032, 4'h1, OKAY);
    read_expect(SEED_THRESHOLD, 32'h0000_0F32, OKAY);
    if (seed_threshold !== 12'hF32) fail("seed_threshold does not follow the byte writes");
    check_wires();
    apply_reset(2);
    @(negedge clk);
    if (seed_threshold !== 12'd0) fail("seed_threshold not cleared by reset");
    read_expect(SEED_THRESHOLD, 32'd0, OKAY);
    check_wires();
  endtask

  // every crossing counts past 65535 within one gate
  task automatic test_rate_saturation();
    et_low  = 0;
    et_high = 1023;
    rate_commit({16'd1700, 6'd0, 10'd0});
    wait_gate_end(1_100_000);
    check_rates(30);
    foreach (rate_bank[g])
      if (rate_bank[g] != 65535) begin
        fail($sformatf("channel %0d counted %0d, expected saturation", g, rate_bank[g]));
        break;
      end
    tag_valid = 1'b0;
  endtask

  // ---------------------------------------------------------------------

  initial begin
    void'($urandom(32'd20260101));
    if ($test$plusargs("trace")) begin
      $dumpfile("eb_regs_tb.vcd");
      $dumpvars(0, eb_regs_tb);
    end
    apply_reset(4);
    @(negedge clk);
    test_reset_values();
    $display("reset values done at cycle %0d", cycle);
    test_access_types();
    $display("access types done at cycle %0d", cycle);
    test_read_write();
    test_channel_order();
    $display("read-write and strobes done at cycle %0d", cycle);
    test_learning_registers();
    $display("learning registers done at cycle %0d", cycle);
    test_commands();
    test_sticky_and_counters();
    test_discard_sticky();
    $display("commands, sticky and counters done at cycle %0d", cycle);
    test_holdoff();
    test_read_with_write();
    $display("hold-off done at cycle %0d", cycle);
    test_channel_blocks();
    $display("channel blocks done at cycle %0d", cycle);
    test_set_blocks();
    $display("coefficient-set blocks done at cycle %0d", cycle);
    test_pattern();
    $display("bunch pattern done at cycle %0d", cycle);
    test_table();
    $display("bunch-position table done at cycle %0d", cycle);
    test_table_addr_meets_read();
    $display("TABLE_ADDR writes beside TABLE_DATA reads done at cycle %0d", cycle);
    test_reset_in_transfer();
    $display("reset in transfer done at cycle %0d", cycle);
    test_input_mode();
    $display("input mode done at cycle %0d", cycle);
    test_seed_threshold();
    $display("seed threshold done at cycle %0d", cycle);
    test_rate_meters();
    $display("rate meters done at cycle %0d", cycle);
    test_rate_oversampled();
    $display("oversampled rate meters done at cycle %0d", cycle);
    if (!$test$plusargs("short")) begin
      test_rate_saturation();
      $display("rate saturation done at cycle %0d", cycle);
    end
    if (errors != 0) $fatal(1, "FAIL eb_regs_tb: %0d errors", errors);
    $display("PASS eb_regs_tb");
    $finish;
  end

endmodule
