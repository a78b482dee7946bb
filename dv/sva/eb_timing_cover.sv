// Cover points of the timing unit, its accept numbering and the bunch-pattern RAM
`include "eb_defs.vh"

// The cover modules of the timing unit and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_timing_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   phase_error,
    input logic                   crossing_error,
    input logic [`EB_PHASE_W-1:0] phase,
    input logic                   crossing_last,
    input logic                   holdoff,
    input logic                   bp_req_valid
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [`EB_PHASE_W-1:0] BLOCK_PHASE = 4'd8;

  // later BCRs out of phase and at the wrong crossing
  c_bcr_phase_error :
  cover property (@(posedge clk) disable iff (!rst_n) phase_error);

  c_bcr_crossing_error :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_error);

  // a bunch-pattern access held back for the bank swap at the orbit wrap
  c_pattern_held_at_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      bp_req_valid && crossing_last && phase >= BLOCK_PHASE && !holdoff);

endmodule

module eb_timing_accept_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   ecr,
    input logic                   external_accept,
    input logic                   internal_accept,
    input logic [`EB_EVENT_W-1:0] event_number
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // an ECR on its own after accepts of the current count
  c_ecr_between_accepts :
  cover property (@(posedge clk) disable iff (!rst_n)
      ecr && !external_accept && !internal_accept && event_number != 0);

endmodule

module eb_pattern_cover (
    input logic       clk,
    input logic       unit_rst_n,
    input logic [1:0] op_state,
    input logic       op_wants_port,
    input logic       op_grant,
    input logic       copy_grant,
    input logic       copy_writes,
    input logic [6:0] copy_addr
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [1:0] OP_WRITE = 2'd3;

  // software write into the shadow bank
  c_bank_write :
  cover property (@(posedge clk) disable iff (!rst_n) op_grant && op_state == OP_WRITE);

  // software access waiting for the RAM port
  c_grant_wait :
  cover property (@(posedge clk) disable iff (!rst_n) op_wants_port && !op_grant);

  // last word of a copy-back into the new shadow bank
  c_copy_back :
  cover property (@(posedge clk) disable iff (!rst_n) copy_grant && copy_writes && copy_addr == 7'd127);

endmodule

bind eb_timing eb_timing_cover u_timing_cover (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .phase_error   (phase_error_reg),
    .crossing_error(crossing_error_reg),
    .phase         (phase_reg),
    .crossing_last (crossing_last),
    .holdoff       (holdoff_reg),
    .bp_req_valid  (bp_req_valid)
);

bind eb_timing_accept eb_timing_accept_cover u_accept_cover (
    .clk            (clk),
    .unit_rst_n     (rst_n),
    .ecr            (ecr),
    .external_accept(external_accept),
    .internal_accept(internal_accept),
    .event_number   (event_reg)
);

bind eb_pattern eb_pattern_cover u_pattern_cover (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .op_state     (op_state_reg),
    .op_wants_port(op_wants_port),
    .op_grant     (op_grant),
    .copy_grant   (copy_grant),
    .copy_writes  (copy_writes),
    .copy_addr    (copy_addr_reg)
);
