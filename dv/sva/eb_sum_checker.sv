// Jet elements and crossing total of eb_sum against sums of the towers that
// count, which leave out the odd slices in oversampled crossings
`include "eb_defs.vh"

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_sum_checker #(
    parameter int NUM_SLICES = 16
) (
    input logic                                                     clk,
    input logic                                                     unit_rst_n,
    input logic                                                     ports_open,
    input logic [                                  `EB_PHASE_W-1:0] phase,
    input logic                                                     oversampled,
    input logic [                          NUM_SLICES*`EB_ET_W-1:0] tower_et,
    input logic [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    input logic [                                  `EB_TOTAL_W-1:0] crossing_total
);

  logic reset_seen;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && ports_open && reset_seen;

  // verilog_format: off
  default disable iff ($sampled(!rst_n));
  // verilog_format: on

  localparam int ET_W = `EB_ET_W;
  localparam int JET_W = `EB_JET_W;
  localparam int PHASES = `EB_PHASES;
  localparam int NUM_JETS = NUM_SLICES * `EB_CHANNELS_PER_SLICE / 4;
  localparam int TREE_LEVELS = $clog2(NUM_SLICES);

  // towers that count in this cycle
  int counted[NUM_SLICES];
  logic counted_full[NUM_SLICES];

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (oversampled && slice % 2 == 1) begin
        counted[slice] = 0;
        counted_full[slice] = 1'b0;
      end else begin
        counted[slice] = int'(tower_et[slice*ET_W+:ET_W]);
        counted_full[slice] = tower_et[slice*ET_W+:ET_W] == `EB_ET_MAX;
      end
    end
  end

  // contribution of this cycle to each jet element and to the total
  int jet_step[NUM_JETS];
  logic jet_step_full[NUM_JETS];
  int total_step;
  logic total_step_full;

  always_comb begin
    total_step = 0;
    total_step_full = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      total_step += counted[slice];
      total_step_full |= counted_full[slice];
    end
    for (int jet = 0; jet < NUM_JETS; jet++) begin
      jet_step[jet] = 0;
      jet_step_full[jet] = 1'b0;
      for (int member = 0; member < 4; member++) begin
        if ((4 * jet + member) % PHASES == int'(phase)) begin
          jet_step[jet] = counted[(4*jet+member)/PHASES];
          jet_step_full[jet] = counted_full[(4*jet+member)/PHASES];
        end
      end
    end
  end

  // Sums restart at every phase 0, as in the unit, and a finished crossing
  // is the one before the second phase 0 after reset or later.
  wire crossing_first = phase == 0;
  int jet_sum[NUM_JETS];
  logic jet_full[NUM_JETS];
  int jet_done[NUM_JETS];
  int total_sum;
  logic total_full;
  int total_done;
  logic [1:0] firsts_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      firsts_seen <= 2'd0;
    end else if (crossing_first && firsts_seen != 2'd2) begin
      firsts_seen <= firsts_seen + 2'd1;
    end
    for (int jet = 0; jet < NUM_JETS; jet++) begin
      if (crossing_first) begin
        jet_sum[jet]  <= jet_step[jet];
        jet_full[jet] <= jet_step_full[jet];
        jet_done[jet] <= jet_full[jet] ? int'(`EB_JET_MAX) : jet_sum[jet];
      end else begin
        jet_sum[jet]  <= jet_sum[jet] + jet_step[jet];
        jet_full[jet] <= jet_full[jet] | jet_step_full[jet];
      end
    end
    if (crossing_first) begin
      total_sum  <= total_step;
      total_full <= total_step_full;
      total_done <= total_full ? int'(`EB_TOTAL_MAX) : total_sum;
    end else begin
      total_sum  <= total_sum + total_step;
      total_full <= total_full | total_step_full;
    end
  end

  wire jets_ready = firsts_seen == 2'd2;

  // the total leaves the adder tree TREE_LEVELS cycles after the elements
  int total_delay[TREE_LEVELS];
  logic [TREE_LEVELS-1:0] total_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) total_ready <= '0;
    else total_ready <= {total_ready[TREE_LEVELS-2:0], jets_ready};
    total_delay[0] <= total_done;
    for (int i = 1; i < TREE_LEVELS; i++) total_delay[i] <= total_delay[i-1];
  end

  for (genvar jet = 0; jet < NUM_JETS; jet++) begin : g_jet
    a_jet_element :
    assert property (@(posedge clk) jets_ready |->
        int'(jet_element[jet*JET_W+:JET_W]) == jet_done[jet])
    else
      $error(
          "eb_sum: jet element %0d is %0d, the counted towers give %0d",
          jet,
          jet_element[jet*JET_W+:JET_W],
          jet_done[jet]
      );
  end

  a_crossing_total :
  assert property (@(posedge clk) total_ready[TREE_LEVELS-1] |->
      int'(crossing_total) == total_delay[TREE_LEVELS-1])
  else
    $error(
        "eb_sum: crossing total %0d, the counted towers give %0d",
        crossing_total,
        total_delay[TREE_LEVELS-1]
    );

endmodule

bind eb_sum eb_sum_checker #(
    .NUM_SLICES(NUM_SLICES)
) u_sum_checker (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .ports_open    (`EB_SVA_PORTS_OPEN),
    .phase         (tag_79[`EB_TAG_PHASE]),
    .oversampled   (tag_79[`EB_TAG_OVERSAMPLED]),
    .tower_et      (tower_et),
    .jet_element   (jet_element),
    .crossing_total(crossing_total)
);
