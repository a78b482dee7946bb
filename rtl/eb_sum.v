// Jet elements and crossing total over the tower ETs that the slices present
// at offset 79. Each jet element accumulates its four channels as they stream
// past and restarts at phase 0. The next phase 0 is the one cycle in which
// every accumulator holds a whole crossing, so all elements are copied to the
// output registers there and hold from T0(n)+95 to T0(n)+109. The total adds
// the slices of each cycle in a registered tree and accumulates the root the
// same way, holding from T0(n)+95+TREE_LEVELS for 15 cycles. In an
// oversampled crossing the odd slices carry time words, so their towers count
// as zero in both.
`include "eb_defs.vh"

module eb_sum #(
    parameter NUM_SLICES = 16
) (
    input  wire                                                     clk,
    input  wire                                                     rst_n,
    // only the phase and the mode of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [                                    `EB_TAG_W-1:0] tag_79,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                          NUM_SLICES*`EB_ET_W-1:0] tower_et,
    output wire [NUM_SLICES*`EB_CHANNELS_PER_SLICE/4*`EB_JET_W-1:0] jet_element,
    output reg  [                                  `EB_TOTAL_W-1:0] crossing_total
);

  localparam ET_W = `EB_ET_W;
  localparam JET_W = `EB_JET_W;
  localparam TOTAL_W = `EB_TOTAL_W;
  localparam PHASES = `EB_PHASES;
  localparam CHANNELS = NUM_SLICES * `EB_CHANNELS_PER_SLICE;
  localparam NUM_JETS = CHANNELS / 4;
  // builds have a multiple of four slices, so the tree has two levels or more
  localparam TREE_LEVELS = $clog2(NUM_SLICES);
  localparam TREE_LEAVES = 1 << TREE_LEVELS;
  localparam NODE_W = ET_W + TREE_LEVELS;

  wire [`EB_PHASE_W-1:0] phase = tag_79[`EB_TAG_PHASE];
  wire crossing_first = (phase == 0);
  wire oversampled = tag_79[`EB_TAG_OVERSAMPLED];

  // towers as summed, odd slices cleared in oversampled crossings
  wire [NUM_SLICES*ET_W-1:0] sum_et;

  genvar slice;
  generate
    for (slice = 0; slice < NUM_SLICES; slice = slice + 1) begin : gen_sum_et
      if (slice % 2 == 1) begin : gen_partner
        assign sum_et[slice*ET_W+:ET_W] = oversampled ? {ET_W{1'b0}} : tower_et[slice*ET_W+:ET_W];
      end else begin : gen_primary
        assign sum_et[slice*ET_W+:ET_W] = tower_et[slice*ET_W+:ET_W];
      end
    end
  endgenerate

  // phase decode
  wire [PHASES-1:0] phase_hot;

  genvar p;
  generate
    for (p = 0; p < PHASES; p = p + 1) begin : gen_phase
      localparam [`EB_PHASE_W-1:0] PHASE = p;
      assign phase_hot[p] = (phase == PHASE);
    end
  endgenerate

  // jet elements
  genvar jet, member;
  generate
    for (jet = 0; jet < NUM_JETS; jet = jet + 1) begin : gen_jet
      wire [4*ET_W-1:0] member_et;
      wire [ET_W-1:0] jet_input;
      wire jet_input_full;
      reg [JET_W-1:0] jet_acc_reg;
      reg jet_full_reg;
      reg [JET_W-1:0] jet_hold_reg;

      // The four channels sit in different phases, so at most one is
      // selected in any cycle.
      for (member = 0; member < 4; member = member + 1) begin : gen_member
        localparam CHANNEL = 4 * jet + member;
        localparam SLICE_OF = CHANNEL / PHASES;
        localparam PHASE_OF = CHANNEL % PHASES;
        assign member_et[member*ET_W+:ET_W] =
            phase_hot[PHASE_OF] ? sum_et[SLICE_OF*ET_W+:ET_W] : {ET_W{1'b0}};
      end

      assign jet_input = member_et[0+:ET_W] | member_et[ET_W+:ET_W] |
                         member_et[2*ET_W+:ET_W] | member_et[3*ET_W+:ET_W];
      assign jet_input_full = (jet_input == `EB_ET_MAX);

      always @(posedge clk) begin
        if (crossing_first) begin
          jet_acc_reg  <= {{(JET_W - ET_W) {1'b0}}, jet_input};
          jet_full_reg <= jet_input_full;
          jet_hold_reg <= jet_full_reg ? `EB_JET_MAX : jet_acc_reg;
        end else begin
          jet_acc_reg  <= jet_acc_reg + {{(JET_W - ET_W) {1'b0}}, jet_input};
          jet_full_reg <= jet_full_reg | jet_input_full;
        end
      end

      assign jet_element[jet*JET_W+:JET_W] = jet_hold_reg;
    end
  endgenerate

  // total adder tree
  // Nodes are numbered as a heap: node i adds nodes 2i and 2i+1, the leaves
  // are TREE_LEAVES to 2*TREE_LEAVES-1 and the root is node 1. Node i is
  // stored at position i-1.
  wire [(2*TREE_LEAVES-1)*NODE_W-1:0] node_sum;
  wire [2*TREE_LEAVES-2:0] node_full;
  reg [(TREE_LEAVES-1)*NODE_W-1:0] tree_sum_reg;
  reg [TREE_LEAVES-2:0] tree_full_reg;
  reg [TREE_LEVELS-1:0] tree_first_reg;

  genvar leaf;
  generate
    for (leaf = 0; leaf < TREE_LEAVES; leaf = leaf + 1) begin : gen_leaf
      if (leaf < NUM_SLICES) begin : gen_slice
        wire [ET_W-1:0] leaf_et = sum_et[leaf*ET_W+:ET_W];
        assign node_sum[(TREE_LEAVES+leaf-1)*NODE_W+:NODE_W] = {{(NODE_W - ET_W) {1'b0}}, leaf_et};
        assign node_full[TREE_LEAVES+leaf-1] = (leaf_et == `EB_ET_MAX);
      end else begin : gen_pad
        assign node_sum[(TREE_LEAVES+leaf-1)*NODE_W+:NODE_W] = {NODE_W{1'b0}};
        assign node_full[TREE_LEAVES+leaf-1] = 1'b0;
      end
    end
  endgenerate

  assign node_sum[0+:(TREE_LEAVES-1)*NODE_W] = tree_sum_reg;
  assign node_full[TREE_LEAVES-2:0] = tree_full_reg;

  integer node;

  always @(posedge clk) begin
    for (node = 1; node < TREE_LEAVES; node = node + 1) begin
      tree_sum_reg[(node-1)*NODE_W+:NODE_W] <= node_sum[(2*node-1)*NODE_W+:NODE_W] +
          node_sum[(2*node)*NODE_W+:NODE_W];
      tree_full_reg[node-1] <= node_full[2*node-1] | node_full[2*node];
    end
  end

  // crossing start alongside the tree
  always @(posedge clk) begin
    if (!rst_n) begin
      tree_first_reg <= {TREE_LEVELS{1'b0}};
    end else begin
      tree_first_reg <= {tree_first_reg[TREE_LEVELS-2:0], crossing_first};
    end
  end

  // total accumulator
  wire root_first = tree_first_reg[TREE_LEVELS-1];
  wire [TOTAL_W-1:0] root_sum = {{(TOTAL_W - NODE_W) {1'b0}}, tree_sum_reg[0+:NODE_W]};
  wire root_full = tree_full_reg[0];
  reg [TOTAL_W-1:0] total_acc_reg;
  reg total_full_reg;

  // The sum of the towers equals the sum of the jet elements, because an
  // element reaches 4095 only through a tower at 1023 and then the total is
  // saturated anyway.
  always @(posedge clk) begin
    if (root_first) begin
      total_acc_reg  <= root_sum;
      total_full_reg <= root_full;
      crossing_total <= total_full_reg ? `EB_TOTAL_MAX : total_acc_reg;
    end else begin
      total_acc_reg  <= total_acc_reg + root_sum;
      total_full_reg <= total_full_reg | root_full;
    end
  end

endmodule
