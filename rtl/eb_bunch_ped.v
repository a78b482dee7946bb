// Bunch-position correction of one slice: the correction table, the apply and
// installed bits, and the table ports. Five columns each hold three channels
// in one 39-bit RAM word per crossing number. A column reads its word once per
// crossing at offset 52+3j and hands the three entries to the filter at offset
// 56, and in the rest of the crossing its port runs install and software
// read-modify-writes one at a time, installs first. The installed bits are
// decided at offset 50 of channel 0 of an orbit start, and every channel takes
// its new installed and apply bits at its own phase, from y[B] on. In an odd
// slice a change of the input mode at that point clears every channel.
`include "eb_defs.vh"

module eb_bunch_ped #(
    parameter SLICE = 0
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // only the phase, crossing and flag fields of the tags are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `EB_TAG_W-1:0] tag_50,
    input  wire [     `EB_TAG_W-1:0] tag_52,
    input  wire [     `EB_TAG_W-1:0] tag_60,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      align_setup_changed,
    input  wire [   `EB_PHASE_W-1:0] align_setup_channel,
    input  wire                      ped_setup_changed,
    input  wire [   `EB_PHASE_W-1:0] ped_setup_channel,
    input  wire                      fir_setup_changed,
    input  wire [   `EB_PHASE_W-1:0] fir_setup_channel,
    input  wire                      learn_valid,
    input  wire [               3:0] learn_slice,
    input  wire [   `EB_PHASE_W-1:0] learn_channel,
    input  wire                      install_start,
    input  wire [               3:0] install_slice,
    input  wire [   `EB_PHASE_W-1:0] install_channel,
    input  wire                      install_write,
    input  wire [`EB_CROSSING_W-1:0] install_crossing,
    input  wire [    `EB_CORR_W-1:0] install_value,
    input  wire                      table_req,
    input  wire                      table_write,
    input  wire [               3:0] table_slice,
    input  wire [   `EB_PHASE_W-1:0] table_channel,
    input  wire [`EB_CROSSING_W-1:0] table_crossing,
    input  wire [    `EB_CORR_W-1:0] table_wdata,
    input  wire [    `EB_CORR_W-1:0] table_wmask,
    input  wire [    `EB_CORR_W-1:0] fir_s,
    input  wire                      fir_t5,
    input  wire                      cfg_write,
    input  wire                      cfg_read,
    input  wire [`EB_CFG_ADDR_W-1:0] cfg_addr,
    // the BUNCH word has its fields in the low byte
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              31:0] cfg_wdata,
    input  wire [               3:0] cfg_wstrb,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [              31:0] cfg_rdata,
    output wire [    `EB_CORR_W-1:0] corr,
    output wire                      corr_applied,
    output wire                      learn_strobe,
    output wire [    `EB_CORR_W-1:0] learn_s,
    output wire                      learn_taint,
    output wire                      gate_changed,
    output wire                      install_changed,
    output wire                      table_ack,
    output wire [    `EB_CORR_W-1:0] table_rdata
);

  localparam CHANNELS = `EB_CHANNELS_PER_SLICE;
  localparam COLUMNS = `EB_BUNCH_COLUMNS;
  localparam SLOTS = `EB_BUNCH_SLOTS;
  localparam PHASES = `EB_PHASES;
  localparam CORR_W = `EB_CORR_W;
  localparam WORD_W = `EB_BUNCH_WORD_W;
  localparam ADDR_W = `EB_BUNCH_ADDR_W;
  localparam PHASE_W = `EB_PHASE_W;
  localparam [3:0] SLICE_ID = SLICE;

  integer i;

  // column and slot of a channel, one-hot
  function [COLUMNS-1:0] column_of;
    input [PHASE_W-1:0] channel;
    begin
      case (channel)
        4'd0, 4'd1, 4'd2: column_of = 5'b00001;
        4'd3, 4'd4, 4'd5: column_of = 5'b00010;
        4'd6, 4'd7, 4'd8: column_of = 5'b00100;
        4'd9, 4'd10, 4'd11: column_of = 5'b01000;
        4'd12, 4'd13, 4'd14: column_of = 5'b10000;
        default: column_of = 5'b00000;
      endcase
    end
  endfunction

  function [SLOTS-1:0] slot_of;
    input [PHASE_W-1:0] channel;
    begin
      case (channel)
        4'd0, 4'd3, 4'd6, 4'd9, 4'd12: slot_of = 3'b001;
        4'd1, 4'd4, 4'd7, 4'd10, 4'd13: slot_of = 3'b010;
        4'd2, 4'd5, 4'd8, 4'd11, 4'd14: slot_of = 3'b100;
        default: slot_of = 3'b000;
      endcase
    end
  endfunction

  function [CHANNELS-1:0] channel_bit;
    input [PHASE_W-1:0] channel;
    begin
      channel_bit = {CHANNELS{1'b0}};
      if (channel < CHANNELS) channel_bit[channel] = 1'b1;
    end
  endfunction

  // tag fields
  wire boundary_valid = tag_50[`EB_TAG_VALID] && tag_50[`EB_TAG_ORBIT_START] &&
      (tag_50[`EB_TAG_PHASE] == {PHASE_W{1'b0}});
  wire boundary_renumber = tag_50[`EB_TAG_RESTART];
  wire boundary_commit = tag_50[`EB_TAG_COMMIT];

  // An odd slice serves partner channels, and a mode commit is a setup
  // change of all of them.
  wire mode_changed;

  generate
    if (SLICE % 2 == 1) begin : g_mode
      wire crossing_start = tag_50[`EB_TAG_VALID] && (tag_50[`EB_TAG_PHASE] == {PHASE_W{1'b0}});
      reg  mode_reg;

      always @(posedge clk) begin
        if (!rst_n) mode_reg <= 1'b0;
        else if (crossing_start) mode_reg <= tag_50[`EB_TAG_OVERSAMPLED];
      end

      assign mode_changed = tag_50[`EB_TAG_OVERSAMPLED] != mode_reg;
    end else begin : g_no_mode
      assign mode_changed = 1'b0;
    end
  endgenerate

  // Port commands are registered, so the columns decide one cycle ahead, from
  // tag_50 registered once.
  reg [ADDR_W-1:0] tag51_crossing_reg;

  always @(posedge clk) begin
    if (!rst_n) tag51_crossing_reg <= {ADDR_W{1'b0}};
    else tag51_crossing_reg <= tag_50[`EB_TAG_CROSSING];
  end

  // tag_52 delayed to offset 54, where the correction is chosen
  reg tag53_valid_reg;
  reg tag54_valid_reg;
  reg [PHASE_W-1:0] tag53_phase_reg;
  reg [PHASE_W-1:0] tag54_phase_reg;
  reg [1:0] tag53_flags_reg;
  reg [1:0] tag54_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tag53_valid_reg <= 1'b0;
      tag54_valid_reg <= 1'b0;
      tag53_phase_reg <= {PHASE_W{1'b0}};
      tag54_phase_reg <= {PHASE_W{1'b0}};
      tag53_flags_reg <= 2'b00;
      tag54_flags_reg <= 2'b00;
    end else begin
      tag53_valid_reg <= tag_52[`EB_TAG_VALID];
      tag54_valid_reg <= tag53_valid_reg;
      tag53_phase_reg <= tag_52[`EB_TAG_PHASE];
      tag54_phase_reg <= tag53_phase_reg;
      tag53_flags_reg <= {tag_52[`EB_TAG_COMMIT], tag_52[`EB_TAG_ORBIT_START]};
      tag54_flags_reg <= tag53_flags_reg;
    end
  end

  // configuration bus decode
  wire [PHASE_W-1:0] cfg_channel = cfg_addr[`EB_CFG_CHANNEL];
  wire cfg_hit = (cfg_addr[`EB_CFG_SLICE] == SLICE_ID) && (cfg_channel < CHANNELS) &&
      (cfg_addr[`EB_CFG_WORD] == `EB_WORD_BUNCH);
  wire [CHANNELS-1:0] cfg_channel_bit = channel_bit(cfg_channel);
  wire cfg_write_hit = cfg_write && cfg_hit && cfg_wstrb[0];

  // per-channel bits
  reg [CHANNELS-1:0] shadow_apply_reg;
  reg [CHANNELS-1:0] active_apply_reg;
  reg [CHANNELS-1:0] armed_reg;
  reg [CHANNELS-1:0] pending_reg;
  reg [CHANNELS-1:0] installed_reg;
  reg [CHANNELS-1:0] active_installed_reg;
  reg [CHANNELS-1:0] setup_changed_reg;

  // setup reports of this commit
  wire [CHANNELS-1:0] align_changed_bit = channel_bit(align_setup_channel);
  wire [CHANNELS-1:0] ped_changed_bit = channel_bit(ped_setup_channel);
  wire [CHANNELS-1:0] fir_changed_bit = channel_bit(fir_setup_channel);
  wire [CHANNELS-1:0] setup_changed_now = ({CHANNELS{align_setup_changed}} & align_changed_bit) |
      ({CHANNELS{ped_setup_changed}} & ped_changed_bit) |
      ({CHANNELS{fir_setup_changed}} & fir_changed_bit);

  wire install_start_hit = install_start && (install_slice == SLICE_ID);
  wire [CHANNELS-1:0] install_channel_bit = channel_bit(install_channel);
  wire [CHANNELS-1:0] install_start_bit = {CHANNELS{install_start_hit}} & install_channel_bit;

  wire [CHANNELS-1:0] setup_cleared = setup_changed_reg | {CHANNELS{mode_changed}};

  // installed bits from this boundary on
  wire [CHANNELS-1:0] installed_set = pending_reg |
      (boundary_commit ? armed_reg : {CHANNELS{1'b0}});
  wire [CHANNELS-1:0] installed_next = boundary_renumber ? {CHANNELS{1'b0}} :
      ((installed_reg | installed_set) & ~setup_cleared);

  wire learn_here = learn_valid && (learn_slice == SLICE_ID);
  wire gate_cleared = learn_here && |(channel_bit(learn_channel) & setup_cleared);
  wire install_cleared = |(pending_reg & setup_cleared);

  reg gate_changed_reg;
  reg install_changed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      installed_reg       <= {CHANNELS{1'b0}};
      pending_reg         <= {CHANNELS{1'b0}};
      setup_changed_reg   <= {CHANNELS{1'b0}};
      gate_changed_reg    <= 1'b0;
      install_changed_reg <= 1'b0;
    end else begin
      gate_changed_reg    <= 1'b0;
      install_changed_reg <= 1'b0;

      if (boundary_valid) begin
        installed_reg       <= installed_next;
        pending_reg         <= install_start_bit;
        setup_changed_reg   <= setup_changed_now;
        gate_changed_reg    <= !boundary_renumber && gate_cleared;
        install_changed_reg <= !boundary_renumber && install_cleared;
      end else begin
        pending_reg       <= pending_reg | install_start_bit;
        setup_changed_reg <= setup_changed_reg | setup_changed_now;
      end
    end
  end

  // shadow apply and install command
  always @(posedge clk) begin
    if (!rst_n) begin
      shadow_apply_reg <= {CHANNELS{1'b0}};
      armed_reg        <= {CHANNELS{1'b0}};
    end else begin
      if (boundary_valid && boundary_commit) armed_reg <= {CHANNELS{1'b0}};

      if (cfg_write_hit) begin
        shadow_apply_reg <= (shadow_apply_reg & ~cfg_channel_bit) |
            (cfg_wdata[`EB_BUNCH_APPLY] ? cfg_channel_bit : {CHANNELS{1'b0}});
        if (cfg_wdata[`EB_BUNCH_INSTALL]) armed_reg <= armed_reg | cfg_channel_bit;
      end
    end
  end

  // install writes, registered as they come, then held until their column is free
  reg install_arrived_reg;
  reg [PHASE_W-1:0] install_arrived_channel_reg;
  reg [ADDR_W-1:0] install_arrived_crossing_reg;
  reg [CORR_W-1:0] install_arrived_value_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      install_arrived_reg          <= 1'b0;
      install_arrived_channel_reg  <= {PHASE_W{1'b0}};
      install_arrived_crossing_reg <= {ADDR_W{1'b0}};
      install_arrived_value_reg    <= {CORR_W{1'b0}};
    end else begin
      install_arrived_reg <= install_write && (install_slice == SLICE_ID);
      if (install_write) begin
        install_arrived_channel_reg  <= install_channel;
        install_arrived_crossing_reg <= install_crossing;
        install_arrived_value_reg    <= install_value;
      end
    end
  end

  reg install_valid_reg;
  reg [ADDR_W-1:0] install_crossing_reg;
  reg [CORR_W-1:0] install_value_reg;
  reg [COLUMNS-1:0] install_column_reg;
  reg [SLOTS-1:0] install_slot_reg;
  wire [COLUMNS-1:0] install_taken;

  always @(posedge clk) begin
    if (!rst_n) begin
      install_valid_reg    <= 1'b0;
      install_crossing_reg <= {ADDR_W{1'b0}};
      install_value_reg    <= {CORR_W{1'b0}};
      install_column_reg   <= {COLUMNS{1'b0}};
      install_slot_reg     <= {SLOTS{1'b0}};
    end else if (install_arrived_reg && (install_arrived_channel_reg < CHANNELS)) begin
      install_valid_reg    <= 1'b1;
      install_crossing_reg <= install_arrived_crossing_reg;
      install_value_reg    <= install_arrived_value_reg;
      install_column_reg   <= column_of(install_arrived_channel_reg);
      install_slot_reg     <= slot_of(install_arrived_channel_reg);
    end else if (|install_taken) begin
      install_valid_reg <= 1'b0;
    end
  end

  // software access, registered as it comes, then held until its column is free
  reg request_reg;
  reg request_write_reg;
  reg [PHASE_W-1:0] request_channel_reg;
  reg [ADDR_W-1:0] request_crossing_reg;
  reg [CORR_W-1:0] request_wdata_reg;
  reg [CORR_W-1:0] request_wmask_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      request_reg          <= 1'b0;
      request_write_reg    <= 1'b0;
      request_channel_reg  <= {PHASE_W{1'b0}};
      request_crossing_reg <= {ADDR_W{1'b0}};
      request_wdata_reg    <= {CORR_W{1'b0}};
      request_wmask_reg    <= {CORR_W{1'b0}};
    end else begin
      request_reg <= table_req && (table_slice == SLICE_ID);
      if (table_req) begin
        request_write_reg    <= table_write;
        request_channel_reg  <= table_channel;
        request_crossing_reg <= table_crossing;
        request_wdata_reg    <= table_wdata;
        request_wmask_reg    <= table_wmask;
      end
    end
  end

  reg software_valid_reg;
  reg software_write_reg;
  reg [ADDR_W-1:0] software_crossing_reg;
  reg [CORR_W-1:0] software_wdata_reg;
  reg [CORR_W-1:0] software_wmask_reg;
  reg [COLUMNS-1:0] software_column_reg;
  reg [SLOTS-1:0] software_slot_reg;
  reg software_refused_reg;
  wire [COLUMNS-1:0] software_taken;

  wire request_valid = request_reg && (request_channel_reg < CHANNELS);

  always @(posedge clk) begin
    if (!rst_n) begin
      software_valid_reg    <= 1'b0;
      software_write_reg    <= 1'b0;
      software_crossing_reg <= {ADDR_W{1'b0}};
      software_wdata_reg    <= {CORR_W{1'b0}};
      software_wmask_reg    <= {CORR_W{1'b0}};
      software_column_reg   <= {COLUMNS{1'b0}};
      software_slot_reg     <= {SLOTS{1'b0}};
      software_refused_reg  <= 1'b0;
    end else begin
      // a channel the slice does not have is answered at once and changes nothing
      software_refused_reg <= request_reg && !request_valid;
      if (request_valid) begin
        software_valid_reg    <= 1'b1;
        software_write_reg    <= request_write_reg;
        software_crossing_reg <= request_crossing_reg;
        software_wdata_reg    <= request_wdata_reg;
        software_wmask_reg    <= request_wmask_reg;
        software_column_reg   <= column_of(request_channel_reg);
        software_slot_reg     <= slot_of(request_channel_reg);
      end else if (|software_taken) begin
        software_valid_reg <= 1'b0;
      end
    end
  end

  // columns
  wire [COLUMNS*WORD_W-1:0] column_words;
  wire [COLUMNS-1:0] column_ack;
  wire [COLUMNS*CORR_W-1:0] column_rdata;

  genvar column;
  generate
    for (column = 0; column < COLUMNS; column = column + 1) begin : g_column
      localparam [PHASE_W-1:0] READ_PHASE = SLOTS * column;
      // A read-modify-write started in this phase would write in the cycle
      // of the next application read.
      localparam [PHASE_W-1:0] CLOSED_PHASE = (SLOTS * column + PHASES - 2) % PHASES;

      reg port_en_reg;
      reg port_we_reg;
      reg [ADDR_W-1:0] port_addr_reg;
      reg [WORD_W-1:0] port_wdata_reg;
      wire [WORD_W-1:0] read_word;

      reg application_read_reg;
      reg application_capture_reg;
      reg [WORD_W-1:0] application_word_reg;

      reg application_due_reg;
      reg window_closed_reg;

      reg rmw_read_reg;
      reg rmw_capture_reg;
      reg rmw_write_reg;
      reg rmw_software_reg;
      reg [ADDR_W-1:0] rmw_addr_reg;
      reg [WORD_W-1:0] rmw_value_reg;
      reg [WORD_W-1:0] rmw_mask_reg;
      reg [SLOTS-1:0] rmw_slot_reg;

      // phases of tag_51, decoded from tag_50
      always @(posedge clk) begin
        if (!rst_n) begin
          application_due_reg <= 1'b0;
          window_closed_reg   <= 1'b0;
        end else begin
          application_due_reg <= tag_50[`EB_TAG_VALID] && (tag_50[`EB_TAG_PHASE] == READ_PHASE);
          window_closed_reg   <= tag_50[`EB_TAG_VALID] && (tag_50[`EB_TAG_PHASE] == CLOSED_PHASE);
        end
      end

      // port requests in priority order
      wire write_load = rmw_capture_reg && rmw_write_reg;
      wire application_load = application_due_reg;
      wire rmw_free = !write_load && !application_load && !window_closed_reg && !rmw_read_reg &&
          !rmw_capture_reg;
      wire install_here = install_valid_reg && install_column_reg[column];
      wire install_load = rmw_free && install_here;
      wire software_load = rmw_free && !install_here && software_valid_reg &&
          software_column_reg[column];

      assign install_taken[column]  = install_load;
      assign software_taken[column] = software_load;

      wire [WORD_W-1:0] install_mask = {
        {CORR_W{install_slot_reg[2]}}, {CORR_W{install_slot_reg[1]}}, {CORR_W{install_slot_reg[0]}}
      };
      wire [WORD_W-1:0] software_mask = {
        {CORR_W{software_slot_reg[2]}} & software_wmask_reg,
        {CORR_W{software_slot_reg[1]}} & software_wmask_reg,
        {CORR_W{software_slot_reg[0]}} & software_wmask_reg
      };

      wire [WORD_W-1:0] merged_word = (read_word & ~rmw_mask_reg) | (rmw_value_reg & rmw_mask_reg);

      always @(posedge clk) begin
        if (!rst_n) begin
          port_en_reg    <= 1'b0;
          port_we_reg    <= 1'b0;
          port_addr_reg  <= {ADDR_W{1'b0}};
          port_wdata_reg <= {WORD_W{1'b0}};
        end else if (write_load) begin
          port_en_reg    <= 1'b1;
          port_we_reg    <= 1'b1;
          port_addr_reg  <= rmw_addr_reg;
          port_wdata_reg <= merged_word;
        end else if (application_load) begin
          port_en_reg   <= 1'b1;
          port_we_reg   <= 1'b0;
          port_addr_reg <= tag51_crossing_reg;
        end else if (install_load) begin
          port_en_reg   <= 1'b1;
          port_we_reg   <= 1'b0;
          port_addr_reg <= install_crossing_reg;
        end else if (software_load) begin
          port_en_reg   <= 1'b1;
          port_we_reg   <= 1'b0;
          port_addr_reg <= software_crossing_reg;
        end else begin
          port_en_reg <= 1'b0;
          port_we_reg <= 1'b0;
        end
      end

      // application word, kept for the whole crossing
      always @(posedge clk) begin
        if (!rst_n) begin
          application_read_reg    <= 1'b0;
          application_capture_reg <= 1'b0;
          application_word_reg    <= {WORD_W{1'b0}};
        end else begin
          application_read_reg    <= application_load && !write_load;
          application_capture_reg <= application_read_reg;
          if (application_capture_reg) application_word_reg <= read_word;
        end
      end

      // read-modify-write context
      always @(posedge clk) begin
        if (!rst_n) begin
          rmw_read_reg     <= 1'b0;
          rmw_capture_reg  <= 1'b0;
          rmw_write_reg    <= 1'b0;
          rmw_software_reg <= 1'b0;
          rmw_addr_reg     <= {ADDR_W{1'b0}};
          rmw_mask_reg     <= {WORD_W{1'b0}};
          rmw_slot_reg     <= {SLOTS{1'b0}};
        end else begin
          rmw_read_reg    <= install_load || software_load;
          rmw_capture_reg <= rmw_read_reg;
          if (install_load) begin
            rmw_write_reg    <= 1'b1;
            rmw_software_reg <= 1'b0;
            rmw_addr_reg     <= install_crossing_reg;
            rmw_mask_reg     <= install_mask;
            rmw_slot_reg     <= install_slot_reg;
          end else if (software_load) begin
            rmw_write_reg    <= software_write_reg;
            rmw_software_reg <= 1'b1;
            rmw_addr_reg     <= software_crossing_reg;
            rmw_mask_reg     <= software_write_reg ? software_mask : {WORD_W{1'b0}};
            rmw_slot_reg     <= software_slot_reg;
          end
        end
      end

      // The value takes no reset: the mask, which is reset, selects its bits,
      // and dropping the reset took it off the tail of the reset fan-out.
      always @(posedge clk) begin
        if (install_load) begin
          rmw_value_reg <= {SLOTS{install_value_reg}};
        end else if (software_load) begin
          rmw_value_reg <= {SLOTS{software_wdata_reg}};
        end
      end

      // software answer, the entry for a read and zero for a write
      wire software_capture = rmw_capture_reg && rmw_software_reg;
      wire [CORR_W-1:0] entry_read = ({CORR_W{rmw_slot_reg[0]}} & read_word[0+:CORR_W]) |
          ({CORR_W{rmw_slot_reg[1]}} & read_word[CORR_W+:CORR_W]) |
          ({CORR_W{rmw_slot_reg[2]}} & read_word[2*CORR_W+:CORR_W]);

      assign column_ack[column] = software_capture;
      assign column_rdata[column*CORR_W+:CORR_W] = (software_capture && !rmw_write_reg) ?
          entry_read : {CORR_W{1'b0}};

      assign column_words[column*WORD_W+:WORD_W] = application_word_reg;

      eb_ram_1p #(
          .DEPTH     (`EB_BUNCH_DEPTH),
          .WIDTH     (WORD_W),
          .ADDR_WIDTH(ADDR_W)
      ) u_table (
          .clk    (clk),
          .en     (port_en_reg),
          .we     (port_we_reg),
          .addr   (port_addr_reg),
          .wr_data(port_wdata_reg),
          .rd_data(read_word)
      );
    end
  endgenerate

  // software answer
  reg table_ack_reg;
  reg [CORR_W-1:0] table_rdata_reg;
  reg [CORR_W-1:0] rdata_any;

  always @(*) begin
    rdata_any = {CORR_W{1'b0}};
    for (i = 0; i < COLUMNS; i = i + 1) begin
      rdata_any = rdata_any | column_rdata[i*CORR_W+:CORR_W];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      table_ack_reg   <= 1'b0;
      table_rdata_reg <= {CORR_W{1'b0}};
    end else begin
      table_ack_reg   <= (|column_ack) || software_refused_reg;
      table_rdata_reg <= rdata_any;
    end
  end

  assign table_ack   = table_ack_reg;
  assign table_rdata = table_rdata_reg;

  // Correction of offset 56, chosen at offset 54 with the bits in force for
  // this crossing. Choosing it a cycle early keeps the last channel of a
  // crossing cut short by a BCR off the next crossing's word of column 0.
  wire [PHASE_W-1:0] corr_channel = tag54_phase_reg;
  wire [CHANNELS-1:0] corr_channel_bit = {CHANNELS{tag54_valid_reg}} & channel_bit(corr_channel);
  wire orbit_start = tag54_flags_reg[0];
  wire commit = tag54_flags_reg[1];

  // The decision of a boundary is copied at offset 53, because a BCR one
  // crossing later brings the next decision at offset 65, before channels 12
  // to 14 of this crossing have chosen their correction.
  reg [CHANNELS-1:0] installed_decided_reg;
  wire decided_load = tag53_valid_reg && tag53_flags_reg[0] && (tag53_phase_reg == {PHASE_W{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) installed_decided_reg <= {CHANNELS{1'b0}};
    else if (decided_load) installed_decided_reg <= installed_reg;
  end

  wire [CHANNELS-1:0] installed_in_force = orbit_start ? installed_decided_reg : active_installed_reg;
  wire [CHANNELS-1:0] apply_in_force = commit ? shadow_apply_reg : active_apply_reg;
  wire corr_enable = |(corr_channel_bit & installed_in_force & apply_in_force);
  reg [CORR_W-1:0] entry_now;

  always @(*) begin
    entry_now = {CORR_W{1'b0}};
    for (i = 0; i < CHANNELS; i = i + 1) begin
      entry_now = entry_now | ({CORR_W{corr_channel_bit[i]}} & column_words[i*CORR_W+:CORR_W]);
    end
  end

  reg [CORR_W-1:0] corr_chosen_reg;
  reg [CORR_W-1:0] corr_reg;
  reg corr_enable_reg;
  reg corr_applied_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      corr_chosen_reg      <= {CORR_W{1'b0}};
      corr_reg             <= {CORR_W{1'b0}};
      corr_enable_reg      <= 1'b0;
      corr_applied_reg     <= 1'b0;
      active_installed_reg <= {CHANNELS{1'b0}};
      active_apply_reg     <= {CHANNELS{1'b0}};
    end else begin
      corr_chosen_reg  <= corr_enable ? entry_now : {CORR_W{1'b0}};
      corr_reg         <= corr_chosen_reg;
      corr_enable_reg  <= corr_enable;
      corr_applied_reg <= corr_enable_reg;
      if (orbit_start) begin
        active_installed_reg <= (active_installed_reg & ~corr_channel_bit) |
            (installed_decided_reg & corr_channel_bit);
      end
      if (commit) begin
        active_apply_reg <= (active_apply_reg & ~corr_channel_bit) |
            (shadow_apply_reg & corr_channel_bit);
      end
    end
  end

  assign corr = corr_reg;
  assign corr_applied = corr_applied_reg;

  // learning channel at offset 61
  reg learn_strobe_reg;
  reg [CORR_W-1:0] learn_s_reg;
  reg learn_taint_reg;

  wire learn_now = learn_here && tag_60[`EB_TAG_VALID] && (tag_60[`EB_TAG_PHASE] == learn_channel);

  always @(posedge clk) begin
    if (!rst_n) begin
      learn_strobe_reg <= 1'b0;
      learn_s_reg      <= {CORR_W{1'b0}};
      learn_taint_reg  <= 1'b0;
    end else begin
      learn_strobe_reg <= learn_now;
      learn_s_reg      <= learn_now ? fir_s : {CORR_W{1'b0}};
      learn_taint_reg  <= learn_now && fir_t5;
    end
  end

  assign learn_strobe    = learn_strobe_reg;
  assign learn_s         = learn_s_reg;
  assign learn_taint     = learn_taint_reg;
  assign gate_changed    = gate_changed_reg;
  assign install_changed = install_changed_reg;

  // configuration read
  reg [31:0] cfg_rdata_reg;
  reg [31:0] read_value;

  always @(*) begin
    read_value = 32'd0;
    read_value[`EB_BUNCH_APPLY] = |(shadow_apply_reg & cfg_channel_bit);
    read_value[`EB_BUNCH_INSTALL] = |(armed_reg & cfg_channel_bit);
    read_value[`EB_BUNCH_INSTALLED] = |(installed_reg & cfg_channel_bit);
  end

  always @(posedge clk) begin
    if (!rst_n) cfg_rdata_reg <= 32'd0;
    else if (cfg_read && cfg_hit) cfg_rdata_reg <= read_value;
    else cfg_rdata_reg <= 32'd0;
  end

  assign cfg_rdata = cfg_rdata_reg;

endmodule
