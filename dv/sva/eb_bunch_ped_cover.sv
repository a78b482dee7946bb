// Cover points of the correction table, its installed bits and the corrected clip
`include "eb_defs.vh"

// The cover modules of the correction and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_bunch_ped_cover (
    input logic                                          clk,
    input logic                                          unit_rst_n,
    // only the phase, flag and valid fields of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [                         `EB_TAG_W-1:0] tag_50,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [            `EB_CHANNELS_PER_SLICE-1:0] installed,
    input logic [            `EB_CHANNELS_PER_SLICE-1:0] pending,
    input logic [            `EB_CHANNELS_PER_SLICE-1:0] armed,
    input logic [            `EB_CHANNELS_PER_SLICE-1:0] setup_changed,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] port_we,
    input logic [`EB_BUNCH_COLUMNS*`EB_BUNCH_ADDR_W-1:0] port_addr,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_read,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_software,
    input logic [                 `EB_BUNCH_COLUMNS-1:0] rmw_write,
    input logic [ `EB_BUNCH_COLUMNS*`EB_BUNCH_SLOTS-1:0] rmw_slot,
    input logic [                        `EB_CORR_W-1:0] corr
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam int COLUMNS = `EB_BUNCH_COLUMNS;
  localparam int SLOTS = `EB_BUNCH_SLOTS;
  localparam int ADDR_W = `EB_BUNCH_ADDR_W;
  localparam logic [4:0] PHASES = 5'(`EB_PHASES);

  wire boundary = tag_50[`EB_TAG_VALID] && tag_50[`EB_TAG_ORBIT_START] &&
      tag_50[`EB_TAG_PHASE] == 4'd0;
  wire renumber = tag_50[`EB_TAG_RESTART];
  wire commit = tag_50[`EB_TAG_COMMIT];

  // boundary points that set, and a set that loses to a clear
  wire [14:0] set_armed = commit ? armed : '0;
  wire [14:0] cleared = renumber ? '1 : setup_changed;
  wire install_finished = boundary && |(pending & ~cleared);
  wire command_effect = boundary && |(set_armed & ~pending & ~installed & ~cleared);
  wire clear_over_set = boundary && |((pending | set_armed) & cleared);

  // Per column, the last install read-modify-write, the last software access
  // and the last write, with their age in cycles up to one crossing.
  logic [COLUMNS-1:0] meeting;
  logic [COLUMNS-1:0] meeting_word;
  logic [COLUMNS-1:0] slots_one_word;
  logic [COLUMNS-1:0] software_write;
  logic [COLUMNS-1:0] software_read;

  genvar column;
  for (column = 0; column < COLUMNS; column++) begin : g_column
    wire [ADDR_W-1:0] addr = port_addr[column*ADDR_W+:ADDR_W];
    wire [SLOTS-1:0] slot = rmw_slot[column*SLOTS+:SLOTS];
    wire install_read = rmw_read[column] && !rmw_software[column];
    wire software_access = rmw_read[column] && rmw_software[column];

    logic [4:0] install_age_reg;
    logic [4:0] software_age_reg;
    logic [4:0] write_age_reg;
    logic [ADDR_W-1:0] install_addr_reg;
    logic [ADDR_W-1:0] software_addr_reg;
    logic [ADDR_W-1:0] write_addr_reg;
    logic [SLOTS-1:0] write_slot_reg;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        install_age_reg <= PHASES;
        software_age_reg <= PHASES;
        write_age_reg <= PHASES;
        install_addr_reg <= '0;
        software_addr_reg <= '0;
        write_addr_reg <= '0;
        write_slot_reg <= '0;
      end else begin
        if (install_read) begin
          install_age_reg  <= '0;
          install_addr_reg <= addr;
        end else if (install_age_reg < PHASES) begin
          install_age_reg <= install_age_reg + 1'b1;
        end
        if (software_access) begin
          software_age_reg  <= '0;
          software_addr_reg <= addr;
        end else if (software_age_reg < PHASES) begin
          software_age_reg <= software_age_reg + 1'b1;
        end
        if (port_we[column]) begin
          write_age_reg  <= '0;
          write_addr_reg <= addr;
          write_slot_reg <= slot;
        end else if (write_age_reg < PHASES) begin
          write_age_reg <= write_age_reg + 1'b1;
        end
      end
    end

    always_comb begin
      meeting[column] = (software_access && install_age_reg < PHASES) ||
          (install_read && software_age_reg < PHASES);
      meeting_word[column] = (software_access && install_age_reg < PHASES &&
                              addr == install_addr_reg) ||
          (install_read && software_age_reg < PHASES && addr == software_addr_reg);
      slots_one_word[column] = port_we[column] && write_age_reg < PHASES &&
          addr == write_addr_reg && slot != write_slot_reg;
      software_write[column] = software_access && rmw_write[column];
      software_read[column] = software_access && !rmw_write[column];
    end
  end

  c_install_finished :
  cover property (@(posedge clk) disable iff (!rst_n) install_finished);

  c_command_installs :
  cover property (@(posedge clk) disable iff (!rst_n) command_effect);

  c_clear_over_set :
  cover property (@(posedge clk) disable iff (!rst_n) clear_over_set);

  c_software_write :
  cover property (@(posedge clk) disable iff (!rst_n) |software_write);

  c_software_read :
  cover property (@(posedge clk) disable iff (!rst_n) |software_read);

  // software and install read-modify-writes of one column within one crossing
  c_meeting :
  cover property (@(posedge clk) disable iff (!rst_n) |meeting);

  c_meeting_word :
  cover property (@(posedge clk) disable iff (!rst_n) |meeting_word);

  c_slots_one_word :
  cover property (@(posedge clk) disable iff (!rst_n) |slots_one_word);

  c_correction :
  cover property (@(posedge clk) disable iff (!rst_n) corr != '0);

endmodule

module eb_fir_corr_cover (
    input logic                     clk,
    input logic                     unit_rst_n,
    input logic [`EB_FIR_SUM_W-1:0] total,
    input logic [   `EB_CSUM_W-1:0] corrected_total,
    input logic [   `EB_DROP_W-1:0] drop
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam int SUM_W = `EB_FIR_SUM_W;
  localparam int CSUM_W = `EB_CSUM_W;
  localparam int Y_W = `EB_Y_W;

  wire signed [SUM_W-1:0] shifted = $signed(total) >>> drop;
  wire signed [CSUM_W-1:0] corrected_shifted = $signed(corrected_total) >>> drop;
  wire low = shifted < 0;
  wire high = !low && |shifted[SUM_W-1:Y_W];
  wire corrected_low = corrected_shifted < 0;
  wire corrected_high = !corrected_low && |corrected_shifted[CSUM_W-1:Y_W];

  // an output that the correction alone takes to either end of the clip
  c_clip_by_correction :
  cover property (@(posedge clk) disable iff (!rst_n)
      (corrected_low && !low) || (corrected_high && !high));

endmodule

bind eb_bunch_ped eb_bunch_ped_cover u_bunch_ped_cover (
    .clk(clk),
    .unit_rst_n(rst_n),
    .tag_50(tag_50),
    .installed(installed_reg),
    .pending(pending_reg),
    .armed(armed_reg),
    .setup_changed(setup_changed_reg),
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
    .corr(corr)
);

bind eb_fir eb_fir_corr_cover u_fir_corr_cover (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .total          (total_reg),
    .corrected_total(corrected_total_reg),
    .drop           (output_drop)
);
