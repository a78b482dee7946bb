// Cover points of the sums, the register file, the accept queue and the top-level ports
`include "eb_defs.vh"

// The chip-level cover modules and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_sum_cover #(
    parameter int NUM_SLICES = 16
) (
    input logic                                 clk,
    input logic                                 unit_rst_n,
    input logic [NUM_SLICES*15/4*`EB_JET_W-1:0] jet_element,
    input logic [              `EB_TOTAL_W-1:0] crossing_total
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam int JETS = NUM_SLICES * 15 / 4;

  logic jet_saturated;

  always_comb begin
    jet_saturated = 1'b0;
    for (int j = 0; j < JETS; j++)
    if (jet_element[j*`EB_JET_W+:`EB_JET_W] == `EB_JET_MAX) jet_saturated = 1'b1;
  end

  c_jet_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) jet_saturated);

  c_total_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) crossing_total == `EB_TOTAL_MAX);

endmodule

module eb_regs_cover (
    input logic       clk,
    input logic       unit_rst_n,
    input logic       write_waiting,
    input logic [2:0] write_region,
    input logic       write_held,
    input logic       write_accept,
    input logic       write_writable,
    input logic [3:0] write_strobe,
    input logic       commit_holdoff
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [2:0] REGION_GLOBAL = 3'd0;
  localparam logic [2:0] REGION_CHANNEL = 3'd2;
  localparam logic [2:0] REGION_PATTERN = 3'd3;
  localparam logic [2:0] REGION_TABLE = 3'd4;
  localparam logic [2:0] REGION_SET = 3'd5;

  wire partial = write_strobe != 4'hF && write_strobe != 4'h0;

  // Covergroups here are sampled from a clocked block, because with a clocking
  // event the simulator reads the coverpoints after the edge's register updates.
  // writes that take effect with some byte strobes low, by region and strobe
  covergroup partial_strobe_cg;
    region: coverpoint write_region {
      bins global_register = {REGION_GLOBAL};
      bins channel = {REGION_CHANNEL};
      bins pattern = {REGION_PATTERN};
      bins table_data = {REGION_TABLE};
      bins set_block = {REGION_SET};
    }
    strobe: coverpoint write_strobe {
      bins byte0 = {4'b0001};
      bins byte1 = {4'b0010};
      bins byte2 = {4'b0100};
      bins byte3 = {4'b1000};
      bins several = {4'd3, 4'd5, 4'd6, 4'd7, 4'd9, 4'd10, 4'd11, 4'd12, 4'd13, 4'd14};
    }
  endgroup

  partial_strobe_cg strobe_cover = new;

  always @(posedge clk)
    if (rst_n && write_accept && write_writable && partial)
      strobe_cover.sample();

  // a shadow or COMMIT write stalled by the hold-off after a commit
  c_write_held_off :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_waiting && write_region != REGION_PATTERN && write_held && commit_holdoff);

endmodule

module eb_accept_queue_cover #(
    parameter int QUEUE_DEPTH = 16
) (
    input logic                             clk,
    input logic                             unit_rst_n,
    input logic                             acc_valid,
    input logic [      `EB_ECR_COUNT_W-1:0] acc_ecr,
    input logic [$clog2(QUEUE_DEPTH+1)-1:0] queue_count
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  logic                       accepted_reg;
  logic [`EB_ECR_COUNT_W-1:0] ecr_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted_reg <= 1'b0;
    end else if (acc_valid) begin
      accepted_reg <= 1'b1;
      ecr_reg <= acc_ecr;
    end
  end

  // the first accept after an ECR finds earlier accepts still queued
  c_ecr_with_queued_accepts :
  cover property (@(posedge clk) disable iff (!rst_n)
      acc_valid && accepted_reg && acc_ecr != ecr_reg && queue_count != 0);

endmodule

module eb_top_cover (
    input logic clk,
    input logic rst_n,
    input logic busy,
    input logic lane_sof,
    input logic header_not_valid,
    input logic awvalid,
    input logic wvalid,
    input logic bvalid,
    input logic bready,
    input logic arvalid,
    input logic rvalid,
    input logic rready,
    input logic tvalid,
    input logic tready,
    input logic tlast
);

  localparam int AGE_MAX = 1023;

  // busy raised by the readout once it was free after reset, then released
  logic free_reg;
  logic raised_reg;
  logic busy_previous_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_reg <= 1'b0;
      raised_reg <= 1'b0;
      busy_previous_reg <= 1'b1;
    end else begin
      busy_previous_reg <= busy;
      if (!busy) free_reg <= 1'b1;
      if (free_reg && busy && !busy_previous_reg) raised_reg <= 1'b1;
    end
  end

  c_busy_raised :
  cover property (@(posedge clk) disable iff (!rst_n) free_reg && busy && !busy_previous_reg);

  c_busy_released :
  cover property (@(posedge clk) disable iff (!rst_n) raised_reg && !busy && busy_previous_reg);

  c_frame_not_valid :
  cover property (@(posedge clk) disable iff (!rst_n) lane_sof && header_not_valid);

  // Age of each open transfer in cycles, counted from the first edge that
  // samples its VALID high. A transfer ends with its last handshake.
  int   write_age;
  int   read_age;
  int   stream_age;
  logic rst_previous_reg;

  always_ff @(posedge clk) begin
    rst_previous_reg <= rst_n;
    if (!rst_n) begin
      write_age  <= 0;
      read_age   <= 0;
      stream_age <= 0;
    end else begin
      if (bvalid && bready) write_age <= 0;
      else if (write_age != 0 || awvalid || wvalid)
        write_age <= write_age < AGE_MAX ? write_age + 1 : AGE_MAX;

      if (rvalid && rready) read_age <= 0;
      else if (read_age != 0 || arvalid) read_age <= read_age < AGE_MAX ? read_age + 1 : AGE_MAX;

      if (tvalid && tready && tlast) stream_age <= 0;
      else if (stream_age != 0 || tvalid)
        stream_age <= stream_age < AGE_MAX ? stream_age + 1 : AGE_MAX;
    end
  end

  // the first edge of a reset, by the age of every transfer it cuts
  covergroup reset_transfer_cg;
    write: coverpoint write_age {bins cycle[] = {[1 : 20]};}
    read: coverpoint read_age {bins cycle[] = {[1 : 20]};}
    stream: coverpoint stream_age {bins cycle[] = {[1 : 20]};}
  endgroup

  reset_transfer_cg reset_cover = new;

  always @(posedge clk) if (!rst_n && rst_previous_reg) reset_cover.sample();

endmodule

bind eb_sum eb_sum_cover #(
    .NUM_SLICES(NUM_SLICES)
) u_sum_cover (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .jet_element   (jet_element),
    .crossing_total(crossing_total)
);

bind eb_regs eb_regs_cover u_regs_cover (
    .clk           (clk),
    .unit_rst_n    (rst_n),
    .write_waiting (wr_decoded_reg),
    .write_region  (wr_region_reg),
    .write_held    (wr_held_reg),
    .write_accept  (wr_accept),
    .write_writable(wr_writable_reg),
    .write_strobe  (wr_req_strb),
    .commit_holdoff(commit_holdoff)
);

bind eb_accept_queue eb_accept_queue_cover #(
    .QUEUE_DEPTH(QUEUE_DEPTH)
) u_queue_cover (
    .clk        (clk),
    .unit_rst_n (rst_n),
    .acc_valid  (acc_valid),
    .acc_ecr    (acc_ecr),
    .queue_count(queue_count)
);

bind eb_top eb_top_cover u_top_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .busy            (busy),
    .lane_sof        (m_lane_sof),
    .header_not_valid(m_tower_data[3]),
    .awvalid         (s_axil_awvalid),
    .wvalid          (s_axil_wvalid),
    .bvalid          (s_axil_bvalid),
    .bready          (s_axil_bready),
    .arvalid         (s_axil_arvalid),
    .rvalid          (s_axil_rvalid),
    .rready          (s_axil_rready),
    .tvalid          (m_axis_tvalid),
    .tready          (m_axis_tready),
    .tlast           (m_axis_tlast)
);
