// Assertions on the AXI4-Lite, configuration-bus, bunch-pattern and table ports of eb_regs

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_regs_checker #(
    parameter int NUM_SLICES = 16
) (
    input logic        clk,
    input logic        unit_rst_n,
    input logic        ports_open,
    input logic [15:0] s_axil_awaddr,
    input logic        s_axil_awvalid,
    input logic        s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [ 3:0] s_axil_wstrb,
    input logic        s_axil_wvalid,
    input logic        s_axil_wready,
    input logic [ 1:0] s_axil_bresp,
    input logic        s_axil_bvalid,
    input logic        s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic        s_axil_arvalid,
    input logic        s_axil_arready,
    input logic [31:0] s_axil_rdata,
    input logic [ 1:0] s_axil_rresp,
    input logic        s_axil_rvalid,
    input logic        s_axil_rready,
    input logic        cfg_write,
    input logic        cfg_read,
    input logic        cfg_set_write,
    input logic        cfg_set_read,
    input logic [ 3:0] cfg_slice,
    input logic        bp_req_valid,
    input logic        bp_req_ready,
    input logic        bp_req_write,
    input logic [ 6:0] bp_req_addr,
    input logic [31:0] bp_req_wdata,
    input logic [ 3:0] bp_req_wstrb,
    input logic        bp_rsp_valid,
    input logic        table_req,
    input logic        table_write,
    input logic [ 3:0] table_slice,
    input logic [ 3:0] table_channel,
    input logic [11:0] table_crossing,
    input logic [12:0] table_wdata,
    input logic [12:0] table_wmask,
    input logic        table_ack,
    input logic        commit_holdoff,
    input logic        write_hold,
    input logic        irq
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

  // Shadow registers and COMMIT, whose writes wait for the end of the hold-off
  function automatic logic held_address(logic [15:2] addr);
    logic [5:0] word;
    logic [3:0] slot;
    logic [3:0] channel_word;
    word = addr[7:2];
    slot = addr[9:6];
    channel_word = addr[5:2];
    if (addr[15:8] == 0)
      return (word == 6'd1) || (word >= 6'd16 && word <= 6'd26) || (word == 6'd34);
    if (addr[15:14] == 2'b01 && int'(addr[13:10]) < NUM_SLICES && slot != 4'd15)
      return channel_word <= 4'd2 || (channel_word >= 4'd5 && channel_word <= 4'd14);
    if (addr[15:14] == 2'b10 && int'(addr[13:10]) < NUM_SLICES && slot != 4'd15)
      return addr[5:4] != 2'd0 && addr[3:2] != 2'd3;
    return 1'b0;
  endfunction

  wire aw_handshake = s_axil_awvalid && s_axil_awready;
  wire w_handshake = s_axil_wvalid && s_axil_wready;
  wire b_handshake = s_axil_bvalid && s_axil_bready;
  wire ar_handshake = s_axil_arvalid && s_axil_arready;
  wire r_handshake = s_axil_rvalid && s_axil_rready;
  wire bp_handshake = bp_req_valid && bp_req_ready;
  wire held_write = held_address(s_axil_awaddr[15:2]);

  // transactions in flight
  int  aw_open;
  int  w_open;
  int  ar_open;
  int  bp_open;
  int  table_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_open    <= 0;
      w_open     <= 0;
      ar_open    <= 0;
      bp_open    <= 0;
      table_open <= 0;
    end else begin
      aw_open    <= aw_open + int'(aw_handshake) - int'(b_handshake);
      w_open     <= w_open + int'(w_handshake) - int'(b_handshake);
      ar_open    <= ar_open + int'(ar_handshake) - int'(r_handshake);
      bp_open    <= bp_open + int'(bp_handshake) - int'(bp_rsp_valid);
      table_open <= table_open + int'(table_req) - int'(table_ack && table_open > 0);
    end
  end

  // The unit shows its reset state from the cycle after a reset cycle. The
  // read side is idle then, so arready is high, and the top closes the port.
  a_quiet_after_reset :
  assert property (@(posedge clk) disable iff (1'b0) !unit_rst_n |=>
      !s_axil_awready && !s_axil_wready && !s_axil_bvalid && !s_axil_rvalid && !irq)
  else $error("eb_regs: ready, valid or irq high after reset");

  // Master side, checked so that a broken stimulus shows up here. The port
  // gate drops these valids when rst_n falls, and the checks stop in that
  // cycle.
  a_awvalid_held :
  assert property (@(posedge clk) s_axil_awvalid && !s_axil_awready |=> s_axil_awvalid && $stable(
      s_axil_awaddr
  ))
  else $error("eb_regs: AWVALID or AWADDR changed before AWREADY");

  a_wvalid_held :
  assert property (@(posedge clk) s_axil_wvalid && !s_axil_wready |=> s_axil_wvalid && $stable(
      s_axil_wdata
  ) && $stable(
      s_axil_wstrb
  ))
  else $error("eb_regs: WVALID or write data changed before WREADY");

  a_arvalid_held :
  assert property (@(posedge clk) s_axil_arvalid && !s_axil_arready |=> s_axil_arvalid && $stable(
      s_axil_araddr
  ))
  else $error("eb_regs: ARVALID or ARADDR changed before ARREADY");

  // slave side
  a_bvalid_held :
  assert property (@(posedge clk) s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("eb_regs: BVALID or BRESP changed before BREADY");

  a_rvalid_held :
  assert property (@(posedge clk) s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rdata
  ) && $stable(
      s_axil_rresp
  ))
  else $error("eb_regs: RVALID or read data changed before RREADY");

  a_write_taken_whole :
  assert property (@(posedge clk) s_axil_awready == s_axil_wready)
  else $error("eb_regs: AWREADY and WREADY differ");

  a_b_after_write :
  assert property (@(posedge clk) s_axil_bvalid |-> aw_open > 0 && w_open > 0)
  else $error("eb_regs: write response without a write");

  a_r_after_read :
  assert property (@(posedge clk) s_axil_rvalid |-> ar_open > 0)
  else $error("eb_regs: read response without a read");

  a_one_write :
  assert property (@(posedge clk) aw_open <= 1 && w_open <= 1 && !(aw_handshake && aw_open == 1))
  else $error("eb_regs: more than one write in flight");

  a_one_read :
  assert property (@(posedge clk) ar_open <= 1 && !(ar_handshake && ar_open == 1))
  else $error("eb_regs: more than one read in flight");

  a_holdoff :
  assert property (@(posedge clk) aw_handshake && commit_holdoff |-> !held_write)
  else $error("eb_regs: shadow write 0x%04x taken during the hold-off", s_axil_awaddr);

  a_write_hold :
  assert property (@(posedge clk) aw_handshake && write_hold |-> !held_write)
  else
    $error("eb_regs: shadow write 0x%04x taken while a pending commit holds writes", s_axil_awaddr);

  a_pattern_write_with_request :
  assert property (@(posedge clk)
      aw_handshake && s_axil_awaddr[15:9] == 7'h08 |-> bp_handshake && bp_req_write)
  else $error("eb_regs: pattern write taken apart from its request");

  // configuration bus
  a_cfg_one_strobe :
  assert property (@(posedge clk) $onehot0({cfg_write, cfg_read, cfg_set_write, cfg_set_read}))
  else $error("eb_regs: more than one of cfg_write, cfg_read, cfg_set_write, cfg_set_read");

  a_cfg_slice :
  assert property (@(posedge clk)
      cfg_write || cfg_read || cfg_set_write || cfg_set_read |-> int'(cfg_slice) < NUM_SLICES)
  else $error("eb_regs: configuration access to missing slice %0d", cfg_slice);

  // bunch-pattern port
  a_bp_request_held :
  assert property (@(posedge clk) bp_req_valid && !bp_req_ready |=> bp_req_valid && $stable(
      bp_req_write
  ) && $stable(
      bp_req_addr
  ) && $stable(
      bp_req_wdata
  ) && $stable(
      bp_req_wstrb
  ))
  else $error("eb_regs: pattern request changed before bp_req_ready");

  a_bp_one_request :
  assert property (@(posedge clk) bp_req_valid |-> bp_open == 0)
  else $error("eb_regs: pattern request while one is in flight");

  a_bp_response_expected :
  assert property (@(posedge clk) bp_rsp_valid |-> bp_open == 1)
  else $error("eb_regs: pattern response without a request");

  // table port
  a_table_one_request :
  assert property (@(posedge clk) table_req |-> table_open == 0)
  else $error("eb_regs: table request while one is outstanding");

  a_table_request_held :
  assert property (@(posedge clk) (table_req || table_open > 0) && !table_ack |=> $stable(
      table_write
  ) && $stable(
      table_slice
  ) && $stable(
      table_channel
  ) && $stable(
      table_crossing
  ) && $stable(
      table_wdata
  ) && $stable(
      table_wmask
  ))
  else $error("eb_regs: table request changed before its answer");

  a_table_channel :
  assert property (@(posedge clk)
      table_req |-> int'(table_slice) < NUM_SLICES && table_channel < 4'd15)
  else $error("eb_regs: table request to slice %0d channel %0d", table_slice, table_channel);

endmodule

bind eb_regs eb_regs_checker #(
    .NUM_SLICES(NUM_SLICES)
) u_regs_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_wdata  (s_axil_wdata),
    .s_axil_wstrb  (s_axil_wstrb),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_araddr (s_axil_araddr),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rdata  (s_axil_rdata),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .cfg_write     (cfg_write),
    .cfg_read      (cfg_read),
    .cfg_set_write (cfg_set_write),
    .cfg_set_read  (cfg_set_read),
    .cfg_slice     (cfg_addr[11:8]),
    .bp_req_valid  (bp_req_valid),
    .bp_req_ready  (bp_req_ready),
    .bp_req_write  (bp_req_write),
    .bp_req_addr   (bp_req_addr),
    .bp_req_wdata  (bp_req_wdata),
    .bp_req_wstrb  (bp_req_wstrb),
    .bp_rsp_valid  (bp_rsp_valid),
    .table_req     (table_req),
    .table_write   (table_write),
    .table_slice   (table_slice),
    .table_channel (table_channel),
    .table_crossing(table_crossing),
    .table_wdata   (table_wdata),
    .table_wmask   (table_wmask),
    .table_ack     (table_ack),
    .commit_holdoff(commit_holdoff),
    .write_hold    (write_hold),
    .irq           (irq)
);
