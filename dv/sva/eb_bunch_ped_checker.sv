// Assertions on the table columns, the table port and the installed bits of eb_bunch_ped
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

// The learning engine drives the install ports in the chip. A unit testbench
// may start install orbits that the engine never would.
`ifndef EB_SVA_LEARN_ENGINE
`define EB_SVA_LEARN_ENGINE 1'b0
`endif

module eb_bunch_ped_checker #(
    parameter int SLICE = 0
) (
    input logic                                          clk,
    input logic                                          unit_rst_n,
    input logic                                          ports_open,
    input logic                                          learn_engine,
    // only the phase, crossing, flag and valid fields of the tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                         `EB_TAG_W-1:0] tag_50,
    input logic [                         `EB_TAG_W-1:0] tag_52,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                          align_setup_changed,
    input logic [                       `EB_PHASE_W-1:0] align_setup_channel,
    input logic                                          ped_setup_changed,
    input logic [                       `EB_PHASE_W-1:0] ped_setup_channel,
    input logic                                          fir_setup_changed,
    input logic [                       `EB_PHASE_W-1:0] fir_setup_channel,
    input logic                                          install_start,
    input logic [                                   3:0] install_slice,
    input logic [                       `EB_PHASE_W-1:0] install_channel,
    input logic                                          install_write,
    input logic [                    `EB_CROSSING_W-1:0] install_crossing,
    input logic                                          table_req,
    input logic [                                   3:0] table_slice,
    input logic                                          table_ack,
    input logic [                        `EB_CORR_W-1:0] table_rdata,
    input logic                                          cfg_write,
    input logic [                    `EB_CFG_ADDR_W-1:0] cfg_addr,
    // the BUNCH fields are in the low byte
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                                  31:0] cfg_wdata,
    input logic [                                   3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [                        `EB_CORR_W-1:0] corr,
    input logic [            `EB_CHANNELS_PER_SLICE-1:0] installed,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] port_en,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] port_we,
    input logic [`EB_BUNCH_COLUMNS*`EB_BUNCH_ADDR_W-1:0] port_addr,
    input logic [`EB_BUNCH_COLUMNS*`EB_BUNCH_WORD_W-1:0] port_wdata,
    input logic [`EB_BUNCH_COLUMNS*`EB_BUNCH_WORD_W-1:0] read_word,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] application_read,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_read,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_software,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_write,
    input logic [ `EB_BUNCH_COLUMNS*`EB_BUNCH_SLOTS-1:0] rmw_slot,
    input logic                                          install_waiting,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] install_column
);

  // Checks start once the reset has reached the unit and the tags have been
  // known for a while. In the chip the tag chain is reset with the unit, but
  // a unit testbench may show unknown tags in its first cycles.
  logic reset_seen;
  logic [4:0] known_count_reg;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  always_ff @(posedge clk) begin
    if (!unit_rst_n || $isunknown({tag_50, tag_52})) known_count_reg <= '0;
    else if (known_count_reg != '1) known_count_reg <= known_count_reg + 5'd1;
  end

  assign rst_n = unit_rst_n && ports_open && reset_seen && known_count_reg == '1;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam int COLUMNS = `EB_BUNCH_COLUMNS;
  localparam int SLOTS = `EB_BUNCH_SLOTS;
  localparam int PHASES = `EB_PHASES;
  localparam int ADDR_W = `EB_BUNCH_ADDR_W;
  localparam int WORD_W = `EB_BUNCH_WORD_W;
  localparam int CORR_W = `EB_CORR_W;
  localparam logic [3:0] SLICE_ID = 4'(SLICE);

  // A software access and an install write are each done within one crossing.
  localparam int ANSWER_BOUND = PHASES;
  localparam int INSTALL_BOUND = PHASES;

  function automatic logic [CHANNELS-1:0] channel_bit(input logic [3:0] channel);
    return (channel < 4'(CHANNELS)) ? CHANNELS'(1) << channel : '0;
  endfunction

  // boundary point, offset 50 of channel 0
  wire boundary = (tag_50[`EB_TAG_VALID] && tag_50[`EB_TAG_ORBIT_START] &&
      tag_50[`EB_TAG_PHASE] == 4'd0) === 1'b1;
  wire renumber = tag_50[`EB_TAG_RESTART];
  wire commit = tag_50[`EB_TAG_COMMIT];

  // setup reports since the last boundary point
  wire [CHANNELS-1:0] changed_now = ({CHANNELS{align_setup_changed}} & channel_bit(
      align_setup_channel
  )) | ({CHANNELS{ped_setup_changed}} & channel_bit(
      ped_setup_channel
  )) | ({CHANNELS{fir_setup_changed}} & channel_bit(
      fir_setup_channel
  ));
  logic [CHANNELS-1:0] changed_reg;

  // shadow apply bits and armed install commands, from the BUNCH writes
  wire cfg_bunch = cfg_write && cfg_wstrb[0] && cfg_addr[`EB_CFG_SLICE] == SLICE_ID &&
      cfg_addr[`EB_CFG_WORD] == `EB_WORD_BUNCH;
  wire [CHANNELS-1:0] cfg_channel = cfg_bunch ? channel_bit(cfg_addr[`EB_CFG_CHANNEL]) : '0;
  logic [CHANNELS-1:0] shadow_apply_reg;
  logic [CHANNELS-1:0] armed_reg;

  // install orbits started since the last boundary point, and the channels
  // that the last boundary point cleared
  wire install_here = install_start && install_slice == SLICE_ID;
  wire [CHANNELS-1:0] install_bit = install_here ? channel_bit(install_channel) : '0;
  logic [CHANNELS-1:0] started_reg;
  logic [CHANNELS-1:0] cleared_reg;

  // In an odd slice a change of the input mode clears every channel. The
  // mode of the crossing before is taken at its phase 0.
  logic mode_before_reg;
  wire crossing_start = (tag_50[`EB_TAG_VALID] && tag_50[`EB_TAG_PHASE] == 4'd0) === 1'b1;
  wire mode_changed = SLICE % 2 == 1 && tag_50[`EB_TAG_OVERSAMPLED] !== mode_before_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) mode_before_reg <= 1'b0;
    else if (crossing_start) mode_before_reg <= tag_50[`EB_TAG_OVERSAMPLED];
  end

  wire [CHANNELS-1:0] clear_reason = (renumber || mode_changed) ? '1 : changed_reg;
  wire [CHANNELS-1:0] set_reason = started_reg | (commit ? armed_reg : '0);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      changed_reg <= '0;
      shadow_apply_reg <= '0;
      armed_reg <= '0;
      started_reg <= '0;
      cleared_reg <= '0;
    end else begin
      if (boundary) begin
        changed_reg <= changed_now;
        started_reg <= install_bit;
        cleared_reg <= clear_reason;
      end else begin
        changed_reg <= changed_reg | changed_now;
        started_reg <= started_reg | install_bit;
      end

      shadow_apply_reg <= (shadow_apply_reg & ~cfg_channel) |
          (cfg_wdata[`EB_BUNCH_APPLY] ? cfg_channel : '0);
      armed_reg <= ((boundary && commit) ? '0 : armed_reg) |
          (cfg_wdata[`EB_BUNCH_INSTALL] ? cfg_channel : '0);
    end
  end

  // Installed bits, against their value and reasons one cycle before
  logic boundary_1_reg;
  logic reset_1_reg;
  logic [CHANNELS-1:0] installed_1_reg;
  logic [CHANNELS-1:0] clear_1_reg;
  logic [CHANNELS-1:0] set_1_reg;

  always_ff @(posedge clk) begin
    boundary_1_reg <= boundary;
    reset_1_reg <= !unit_rst_n;
    installed_1_reg <= installed;
    clear_1_reg <= clear_reason;
    set_1_reg <= set_reason;
  end

  a_installed_at_boundary :
  assert property (@(posedge clk) installed != installed_1_reg |-> boundary_1_reg || reset_1_reg)
  else $error("eb_bunch_ped: installed bits changed away from a boundary point");

  // every report of a commit is in before the boundary point acts on it
  a_setup_report_before_boundary :
  assert property (@(posedge clk) boundary |-> changed_now == '0)
  else $error("eb_bunch_ped: setup report in the cycle of the boundary point");

  a_clear_wins :
  assert property (@(posedge clk) boundary_1_reg |-> (installed & clear_1_reg) == '0)
  else $error("eb_bunch_ped: installed bits %h set although cleared", installed);

  a_set_with_reason :
  assert property (@(posedge clk) boundary_1_reg |->
      (installed & ~installed_1_reg & ~set_1_reg) == '0)
  else $error("eb_bunch_ped: installed bits %h set without an install or a command", installed);

  a_clear_with_reason :
  assert property (@(posedge clk) boundary_1_reg |->
      (installed_1_reg & ~installed & ~clear_1_reg) == '0)
  else $error("eb_bunch_ped: installed bits cleared without a reason");

  // A boundary that restarts the crossing numbers or changes a channel's
  // setup discards the gate that ends there, so no install orbit of that
  // channel starts with it.
  a_no_install_after_clear :
  assert property (@(posedge clk) learn_engine && install_here |-> (install_bit & cleared_reg) == '0)
  else
    $error(
        "eb_bunch_ped: install of channel %0d after a boundary that cleared it", install_channel
    );

  // tag of offset 56, where the correction leaves
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`EB_TAG_W-1:0] tag_53_reg;
  logic [`EB_TAG_W-1:0] tag_54_reg;
  logic [`EB_TAG_W-1:0] tag_55_reg;
  logic [`EB_TAG_W-1:0] tag_56_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      tag_53_reg <= '0;
      tag_54_reg <= '0;
      tag_55_reg <= '0;
      tag_56_reg <= '0;
    end else begin
      tag_53_reg <= tag_52;
      tag_54_reg <= tag_53_reg;
      tag_55_reg <= tag_54_reg;
      tag_56_reg <= tag_55_reg;
    end
  end

  wire valid_56 = tag_56_reg[`EB_TAG_VALID];
  wire [3:0] channel_56 = tag_56_reg[`EB_TAG_PHASE];
  wire orbit_first_56 = (valid_56 && tag_56_reg[`EB_TAG_ORBIT_START] && channel_56 == 4'd0) === 1'b1;
  wire [CHANNELS-1:0] channel_bit_56 = valid_56 ? channel_bit(channel_56) : '0;

  // The installed bits decided at a boundary point hold from crossing B at
  // offset 56, which a boundary one crossing later can pass before the last
  // channels of B, so the decisions wait in a queue of two.
  logic decided_reg;
  logic [1:0][CHANNELS-1:0] decision_reg;
  logic [1:0] decision_count_reg;
  logic [CHANNELS-1:0] installed_force_reg;
  logic [CHANNELS-1:0] apply_force_reg;

  wire push = decided_reg;
  wire pop = orbit_first_56;
  wire [CHANNELS-1:0] decision_head = (decision_count_reg == 2'd0) ? installed : decision_reg[0];
  wire [CHANNELS-1:0] installed_force = pop ? decision_head : installed_force_reg;
  wire [CHANNELS-1:0] apply_force = (valid_56 && tag_56_reg[`EB_TAG_COMMIT]) ?
      ((apply_force_reg & ~channel_bit_56) | (shadow_apply_reg & channel_bit_56)) :
      apply_force_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      decided_reg <= 1'b0;
      decision_reg <= '0;
      decision_count_reg <= '0;
      installed_force_reg <= '0;
      apply_force_reg <= '0;
    end else begin
      decided_reg <= boundary;
      if (push && pop) begin
        if (decision_count_reg == 2'd1) begin
          decision_reg[0] <= installed;
        end else if (decision_count_reg == 2'd2) begin
          decision_reg[0] <= decision_reg[1];
          decision_reg[1] <= installed;
        end
      end else if (pop) begin
        decision_reg[0] <= decision_reg[1];
        decision_count_reg <= decision_count_reg - 2'd1;
      end else if (push) begin
        decision_reg[decision_count_reg[0]] <= installed;
        decision_count_reg <= decision_count_reg + 2'd1;
      end
      installed_force_reg <= installed_force;
      apply_force_reg <= apply_force;
    end
  end

  a_decision_queue :
  assert property (@(posedge clk) (!pop || push || decision_count_reg != 2'd0) &&
      (!push || pop || decision_count_reg != 2'd2))
  else $error("eb_bunch_ped: boundary decisions and orbit starts at offset 56 out of step");

  a_corr_gated :
  assert property (@(posedge clk) corr !== '0 |-> |(channel_bit_56 & installed_force & apply_force))
  else
    $error(
        "eb_bunch_ped: correction %h on channel %0d without its apply and installed bits",
        corr,
        channel_56
    );

  // Entry of each channel from the last application read of its column,
  // picked at offset 54 like the unit does, because a BCR that cuts a
  // crossing short in phase 0 to 2 brings the next read of column 0 before
  // offset 56 of the last channel.
  wire [COLUMNS*WORD_W-1:0] application_words;
  wire [3:0] channel_54 = tag_54_reg[`EB_TAG_PHASE];
  logic [CORR_W-1:0] entry_55_reg;
  logic [CORR_W-1:0] entry_56_reg;

  always_ff @(posedge clk) begin
    entry_55_reg <= application_words[channel_54*CORR_W+:CORR_W];
    entry_56_reg <= entry_55_reg;
  end

  a_corr_entry :
  assert property (@(posedge clk) |(channel_bit_56 & installed_force & apply_force) |->
      corr === entry_56_reg)
  else $error("eb_bunch_ped: correction of channel %0d is not its table entry", channel_56);

  // Table port
  wire request_here = table_req && table_slice == SLICE_ID;
  logic outstanding_reg;
  logic [5:0] answer_wait_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      outstanding_reg <= 1'b0;
      answer_wait_reg <= '0;
    end else begin
      if (request_here) outstanding_reg <= 1'b1;
      else if (table_ack) outstanding_reg <= 1'b0;
      answer_wait_reg <= (request_here || !outstanding_reg) ? '0 : answer_wait_reg + 1'b1;
    end
  end

  a_one_request :
  assert property (@(posedge clk) request_here |-> !outstanding_reg || table_ack)
  else $error("eb_bunch_ped: table request while one is outstanding");

  a_answer_requested :
  assert property (@(posedge clk) table_ack |-> outstanding_reg)
  else $error("eb_bunch_ped: table answer without a request");

  a_answer_in_time :
  assert property (@(posedge clk) outstanding_reg |-> answer_wait_reg < 6'(ANSWER_BOUND))
  else $error("eb_bunch_ped: no table answer %0d cycles after the request", ANSWER_BOUND);

  a_rdata_idle_zero :
  assert property (@(posedge clk) !table_ack |-> table_rdata == '0)
  else $error("eb_bunch_ped: table read data without an answer");

  // Install writes, one waiting at a time, each taken within one crossing.
  // An install write replaces the one waiting two cycles after it arrives,
  // so the tracker takes it then.
  logic [1:0] install_arrival_reg;
  logic [1:0][3:0] install_channel_reg;
  logic [1:0][ADDR_W-1:0] install_crossing_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      install_arrival_reg  <= '0;
      install_channel_reg  <= '0;
      install_crossing_reg <= '0;
    end else begin
      install_arrival_reg <= {
        install_arrival_reg[0],
        install_write && install_slice == SLICE_ID && install_channel < 4'(CHANNELS)
      };
      install_channel_reg <= {install_channel_reg[0], install_channel};
      install_crossing_reg <= {install_crossing_reg[0], install_crossing};
    end
  end

  wire install_arrival = install_arrival_reg[1];
  wire [2:0] install_column_number = 3'(install_channel_reg[1] / SLOTS);
  logic install_pending_reg;
  logic [2:0] install_pending_column_reg;
  logic [ADDR_W-1:0] install_pending_addr_reg;
  logic [5:0] install_wait_reg;
  logic [COLUMNS-1:0] install_read;

  always_comb begin
    for (int j = 0; j < COLUMNS; j++) install_read[j] = rmw_read[j] && !rmw_software[j];
  end

  wire install_landed = install_pending_reg && install_read[install_pending_column_reg] &&
      port_addr[install_pending_column_reg*ADDR_W+:ADDR_W] == install_pending_addr_reg;

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      install_pending_reg <= 1'b0;
      install_pending_column_reg <= '0;
      install_pending_addr_reg <= '0;
      install_wait_reg <= '0;
    end else begin
      if (install_arrival) begin
        install_pending_reg <= 1'b1;
        install_pending_column_reg <= install_column_number;
        install_pending_addr_reg <= install_crossing_reg[1];
      end else if (install_landed) begin
        install_pending_reg <= 1'b0;
      end
      install_wait_reg <= install_arrival ? '0 : install_wait_reg + 6'(install_pending_reg);
    end
  end

  a_install_one_waiting :
  assert property (@(posedge clk) install_arrival |-> !install_pending_reg || install_landed)
  else $error("eb_bunch_ped: install write arrived before the previous one was taken");

  a_install_in_time :
  assert property (@(posedge clk) install_pending_reg |-> install_wait_reg < 6'(INSTALL_BOUND))
  else $error("eb_bunch_ped: install write not taken within %0d cycles", INSTALL_BOUND);

  a_install_read_expected :
  assert property (@(posedge clk) |install_read |-> install_landed)
  else $error("eb_bunch_ped: install read-modify-write without an install write");

  // The columns take their read cycles from tag_50, so tag_52 is rebuilt from
  // it here. A unit testbench that restarts its tags after a reset still
  // shows the old tag_50 for a cycle.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [`EB_TAG_W-1:0] tag_51_reg;
  logic [`EB_TAG_W-1:0] tag_52_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      tag_51_reg <= '0;
      tag_52_reg <= '0;
    end else begin
      tag_51_reg <= tag_50;
      tag_52_reg <= tag_51_reg;
    end
  end

  // A BCR that moves the phase can put a write on the application read of
  // the first crossing after it, whose corrections are zero anyway, so that
  // crossing is left out of the read check.
  logic valid_53_reg;
  logic [3:0] phase_53_reg;
  logic jumped_reg;

  wire [3:0] phase_52 = tag_52_reg[`EB_TAG_PHASE];
  wire [3:0] phase_expected = (phase_53_reg == 4'(PHASES - 1)) ? 4'd0 : phase_53_reg + 4'd1;
  wire jump = tag_52_reg[`EB_TAG_VALID] && valid_53_reg && phase_52 != phase_expected;
  wire after_jump = jump || (jumped_reg && phase_52 != 4'd0);

  always_ff @(posedge clk) begin
    if (!unit_rst_n) begin
      valid_53_reg <= 1'b0;
      phase_53_reg <= '0;
      jumped_reg   <= 1'b0;
    end else begin
      valid_53_reg <= tag_52_reg[`EB_TAG_VALID];
      phase_53_reg <= phase_52;
      jumped_reg   <= after_jump;
    end
  end

  // Column sequencers
  genvar column;
  for (column = 0; column < COLUMNS; column++) begin : g_column
    localparam logic [3:0] READ_PHASE = 4'(SLOTS * column);

    wire [ADDR_W-1:0] addr = port_addr[column*ADDR_W+:ADDR_W];
    wire [WORD_W-1:0] wdata = port_wdata[column*WORD_W+:WORD_W];
    wire [WORD_W-1:0] rdata = read_word[column*WORD_W+:WORD_W];
    wire [SLOTS-1:0] slot = rmw_slot[column*SLOTS+:SLOTS];
    wire [WORD_W-1:0] slot_mask = {{CORR_W{slot[2]}}, {CORR_W{slot[1]}}, {CORR_W{slot[0]}}};
    wire read_due = tag_52_reg[`EB_TAG_VALID] && phase_52 == READ_PHASE;

    // the word of every crossing is read at offset 52 + 3j, and only then
    a_application_read :
    assert property (@(posedge clk) read_due && !after_jump |-> port_en[column] && !port_we[column] &&
        application_read[column] && addr == tag_52_reg[`EB_TAG_CROSSING])
    else $error("eb_bunch_ped: column %0d missed its application read", column);

    a_application_read_due :
    assert property (@(posedge clk) application_read[column] |-> read_due)
    else $error("eb_bunch_ped: column %0d application read out of its cycle", column);

    a_port_use :
    assert property (@(posedge clk) $onehot0(
        {application_read[column], rmw_read[column], port_we[column]}
    ) && (port_en[column] == |{application_read[column], rmw_read[column], port_we[column]}))
    else $error("eb_bunch_ped: column %0d port cycle of no single kind", column);

    // port history of the two cycles before
    logic read_1_reg;
    logic read_2_reg;
    logic write_read_1_reg;
    logic write_read_2_reg;
    logic install_waits_reg;
    logic [ADDR_W-1:0] addr_1_reg;
    logic [ADDR_W-1:0] addr_2_reg;
    logic [WORD_W-1:0] rdata_1_reg;
    logic application_1_reg;
    logic [WORD_W-1:0] application_word_reg;

    always_ff @(posedge clk) begin
      read_1_reg <= rmw_read[column];
      read_2_reg <= read_1_reg;
      write_read_1_reg <= rmw_read[column] && rmw_write[column];
      write_read_2_reg <= write_read_1_reg;
      install_waits_reg <= install_waiting && install_column[column];
      addr_1_reg <= addr;
      addr_2_reg <= addr_1_reg;
      rdata_1_reg <= rdata;
      application_1_reg <= application_read[column];
      if (application_1_reg) application_word_reg <= rdata;
    end

    assign application_words[column*WORD_W+:WORD_W] = application_word_reg;

    // A read-modify-write holds the port's read-modify-write slot for three
    // cycles and writes in the third, so two never interleave. The
    // application read may fall in the second.
    a_rmw_alone :
    assert property (@(posedge clk) rmw_read[column] |-> !read_1_reg && !read_2_reg)
    else $error("eb_bunch_ped: column %0d read-modify-writes overlap", column);

    a_rmw_write :
    assert property (@(posedge clk) port_we[column] == write_read_2_reg &&
        (!port_we[column] || addr == addr_2_reg))
    else $error("eb_bunch_ped: column %0d write apart from its read", column);

    // the other channels of the word keep what the read returned
    a_other_slots_kept :
    assert property (@(posedge clk) port_we[column] |-> (wdata & ~slot_mask) === (rdata_1_reg & ~slot_mask))
    else $error("eb_bunch_ped: column %0d write changed another channel of the word", column);

    // installs first, when both wait
    a_install_first :
    assert property (@(posedge clk) rmw_read[column] && rmw_software[column] |-> !install_waits_reg)
    else $error("eb_bunch_ped: column %0d served software before a waiting install", column);
  end

endmodule

bind eb_bunch_ped eb_bunch_ped_checker #(
    .SLICE(SLICE)
) u_bunch_ped_checker (
    .clk(clk),
    .unit_rst_n(rst_n),
    .ports_open(`EB_SVA_PORTS_OPEN),
    .learn_engine(`EB_SVA_LEARN_ENGINE),
    .tag_50(tag_50),
    .tag_52(tag_52),
    .align_setup_changed(align_setup_changed),
    .align_setup_channel(align_setup_channel),
    .ped_setup_changed(ped_setup_changed),
    .ped_setup_channel(ped_setup_channel),
    .fir_setup_changed(fir_setup_changed),
    .fir_setup_channel(fir_setup_channel),
    .install_start(install_start),
    .install_slice(install_slice),
    .install_channel(install_channel),
    .install_write(install_write),
    .install_crossing(install_crossing),
    .table_req(table_req),
    .table_slice(table_slice),
    .table_ack(table_ack),
    .table_rdata(table_rdata),
    .cfg_write(cfg_write),
    .cfg_addr(cfg_addr),
    .cfg_wdata(cfg_wdata),
    .cfg_wstrb(cfg_wstrb),
    .corr(corr),
    .installed(installed_reg),
    .port_en({
      g_column[4].port_en_reg,
      g_column[3].port_en_reg,
      g_column[2].port_en_reg,
      g_column[1].port_en_reg,
      g_column[0].port_en_reg
    }),
    .port_we({
      g_column[4].port_we_reg,
      g_column[3].port_we_reg,
      g_column[2].port_we_reg,
      g_column[1].port_we_reg,
      g_column[0].port_we_reg
    }),
    .port_addr({
      g_column[4].port_addr_reg,
      g_column[3].port_addr_reg,
      g_column[2].port_addr_reg,
      g_column[1].port_addr_reg,
      g_column[0].port_addr_reg
    }),
    .port_wdata({
      g_column[4].port_wdata_reg,
      g_column[3].port_wdata_reg,
      g_column[2].port_wdata_reg,
      g_column[1].port_wdata_reg,
      g_column[0].port_wdata_reg
    }),
    .read_word({
      g_column[4].read_word,
      g_column[3].read_word,
      g_column[2].read_word,
      g_column[1].read_word,
      g_column[0].read_word
    }),
    .application_read({
      g_column[4].application_read_reg,
      g_column[3].application_read_reg,
      g_column[2].application_read_reg,
      g_column[1].application_read_reg,
      g_column[0].application_read_reg
    }),
    .rmw_read({
      g_column[4].rmw_read_reg,
      g_column[3].rmw_read_reg,
      g_column[2].rmw_read_reg,
      g_column[1].rmw_read_reg,
      g_column[0].rmw_read_reg
    }),
    .rmw_software({
      g_column[4].rmw_software_reg,
      g_column[3].rmw_software_reg,
      g_column[2].rmw_software_reg,
      g_column[1].rmw_software_reg,
      g_column[0].rmw_software_reg
    }),
    .rmw_write({
      g_column[4].rmw_write_reg,
      g_column[3].rmw_write_reg,
      g_column[2].rmw_write_reg,
      g_column[1].rmw_write_reg,
      g_column[0].rmw_write_reg
    }),
    .rmw_slot({
      g_column[4].rmw_slot_reg,
      g_column[3].rmw_slot_reg,
      g_column[2].rmw_slot_reg,
      g_column[1].rmw_slot_reg,
      g_column[0].rmw_slot_reg
    }),
    .install_waiting(install_valid_reg),
    .install_column(install_column_reg)
);
