// Cover points of the trigger objects, taken from the frames at the output ports
`include "eb_defs.vh"

// The cover module and its bind share this file.
/* verilator lint_off DECLFILENAME */

module eb_cluster_cover #(
    parameter int NUM_SLICES = 16
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               lane_sof,
    input logic [NUM_SLICES/4*`EB_LANE_W-1:0] jet_data,
    input logic [NUM_SLICES/4*`EB_LANE_W-1:0] object_data,
    input logic [                       15:0] awaddr,
    input logic                               awvalid,
    input logic                               awready,
    input logic [                       31:0] wdata,
    input logic [                        3:0] wstrb,
    input logic                               wvalid,
    input logic                               wready
);

  localparam int COLUMNS = NUM_SLICES / 4;
  localparam int ROWS = 15;
  localparam int SLOTS = 8;
  localparam int PAYLOAD_W = 208;
  localparam int PAYLOAD_WORDS = 13;
  localparam int OUTSIDE = 15;
  localparam logic [15:0] SEED_THRESHOLD_ADDR = 16'h0090;

  // Frame words on the lanes: 0 with m_lane_sof, 1 to 14 after it, 15 outside a frame
  logic [3:0] word_reg;
  logic [15:0] header_reg;
  logic [PAYLOAD_W-1:0] jet_payload_reg[COLUMNS];
  logic [PAYLOAD_W-1:0] object_payload_reg[COLUMNS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= 4'(OUTSIDE);
    end else if (lane_sof) begin
      word_reg   <= 4'd1;
      header_reg <= object_data[15:0];
    end else if (word_reg != 4'(OUTSIDE)) begin
      word_reg <= word_reg + 4'd1;
      if (word_reg <= 4'(PAYLOAD_WORDS))
        for (int j = 0; j < COLUMNS; j++) begin
          jet_payload_reg[j] <= {jet_payload_reg[j][PAYLOAD_W-17:0], jet_data[16*j+:16]};
          object_payload_reg[j] <= {object_payload_reg[j][PAYLOAD_W-17:0], object_data[16*j+:16]};
        end
    end
  end

  // a whole valid frame is held while its CRC word is on the lanes
  wire frame_done = word_reg == 4'(PAYLOAD_WORDS + 1) && !lane_sof && !header_reg[3];

  function automatic int element(int column, int row);
    if (column < 0 || column >= COLUMNS || row < 0 || row >= ROWS) return 0;
    return int'(jet_payload_reg[column][PAYLOAD_W-1-12*row-:12]);
  endfunction

  function automatic int object_count(int column);
    return int'(object_payload_reg[column][PAYLOAD_W-1-:4]);
  endfunction

  function automatic int object_row(int column, int slot);
    return int'(object_payload_reg[column][PAYLOAD_W-5-21*slot-:4]);
  endfunction

  function automatic bit object_saturated(int column, int slot);
    return object_payload_reg[column][PAYLOAD_W-9-21*slot];
  endfunction

  // Seeds two rows apart in one column share three window elements. In a bent plateau the
  // element between them in a neighbouring column equals both seeds.
  logic shared_window;
  logic bent_plateau;
  logic saturated_inside;
  logic saturated_outside;

  always_comb begin
    shared_window = 1'b0;
    bent_plateau = 1'b0;
    saturated_inside = 1'b0;
    saturated_outside = 1'b0;
    for (int j = 0; j < COLUMNS; j++) begin
      for (int i = 0; i < SLOTS; i++) begin
        int row;
        if (i >= object_count(j)) continue;
        row = object_row(j, i);
        if (object_saturated(j, i)) saturated_inside = 1'b1;
        else
          for (int dc = -2; dc <= 2; dc++)
          for (int dr = -2; dr <= 2; dr++)
          if (element(j + dc, row + dr) == `EB_JET_MAX) saturated_outside = 1'b1;
        if (i + 1 < object_count(j) && object_row(j, i + 1) == row + 2) begin
          shared_window = 1'b1;
          if (element(
                  j, row
              ) == element(
                  j, row + 2
              ) && (element(
                  j - 1, row + 1
              ) == element(
                  j, row
              ) || element(
                  j + 1, row + 1
              ) == element(
                  j, row
              )))
            bent_plateau = 1'b1;
        end
      end
    end
  end

  c_shared_window :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && shared_window);

  c_bent_plateau :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && bent_plateau);

  c_saturated_inside :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && saturated_inside);

  c_saturated_outside :
  cover property (@(posedge clk) disable iff (!rst_n) frame_done && saturated_outside);

  // Covergroups are sampled from a clocked block, as in the other cover modules
  int count_point;
  int place_point;

  covergroup object_count_cg;
    count: coverpoint count_point {bins objects[] = {[0 : 8]};}
  endgroup

  // corners, the two edge columns and the top and bottom rows
  covergroup seed_place_cg;
    place: coverpoint place_point {
      bins top_first_column = {0};
      bins bottom_first_column = {1};
      bins top_last_column = {2};
      bins bottom_last_column = {3};
      bins side_first_column = {4};
      bins side_last_column = {5};
      bins top_row = {6};
      bins bottom_row = {7};
    }
  endgroup

  object_count_cg count_cover = new;
  seed_place_cg   place_cover = new;

  always @(posedge clk) begin
    if (rst_n && frame_done) begin
      for (int j = 0; j < COLUMNS; j++) begin
        count_point = object_count(j);
        count_cover.sample();
        for (int i = 0; i < SLOTS; i++) begin
          int row;
          if (i >= object_count(j)) continue;
          row = object_row(j, i);
          // the small build's single column is both edge columns
          for (int edge_column = 0; edge_column < 2; edge_column++) begin
            if (j != (edge_column == 0 ? 0 : COLUMNS - 1)) continue;
            place_point = row == 0 ? 2 * edge_column : row == ROWS - 1 ? 2 * edge_column + 1 :
                4 + edge_column;
            place_cover.sample();
          end
          if (row == 0 || row == ROWS - 1) begin
            place_point = row == 0 ? 6 : 7;
            place_cover.sample();
          end
        end
      end
    end
  end

  // A SEED_THRESHOLD write seen at the port, then the first commit frame after it that gives
  // the objects a new value
  logic        aw_taken_reg;
  logic        w_taken_reg;
  logic [15:0] address_reg;
  logic [31:0] data_reg;
  logic [ 3:0] strobe_reg;
  logic [11:0] shadow_reg;
  logic [11:0] active_reg;
  logic        aw_taken;
  logic        w_taken;
  logic [15:0] address;
  logic [31:0] data;
  logic [ 3:0] strobe;

  always_comb begin
    aw_taken = aw_taken_reg || (awvalid && awready);
    w_taken = w_taken_reg || (wvalid && wready);
    address = aw_taken_reg ? address_reg : awaddr;
    data = w_taken_reg ? data_reg : wdata;
    strobe = w_taken_reg ? strobe_reg : wstrb;
  end

  wire commit_frame = lane_sof && object_data[0] && !object_data[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_taken_reg <= 1'b0;
      w_taken_reg  <= 1'b0;
      shadow_reg   <= `EB_SEED_THR_DEFAULT;
      active_reg   <= `EB_SEED_THR_DEFAULT;
    end else begin
      if (aw_taken && w_taken) begin
        aw_taken_reg <= 1'b0;
        w_taken_reg  <= 1'b0;
        if (address[15:2] == SEED_THRESHOLD_ADDR[15:2]) begin
          if (strobe[0]) shadow_reg[7:0] <= data[7:0];
          if (strobe[1]) shadow_reg[11:8] <= data[11:8];
        end
      end else begin
        aw_taken_reg <= aw_taken;
        w_taken_reg  <= w_taken;
        if (awvalid && awready) address_reg <= awaddr;
        if (wvalid && wready) begin
          data_reg   <= wdata;
          strobe_reg <= wstrb;
        end
      end
      if (commit_frame) active_reg <= shadow_reg;
    end
  end

  c_threshold_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_frame && shadow_reg != active_reg);

endmodule

bind eb_top eb_cluster_cover #(
    .NUM_SLICES(NUM_SLICES)
) u_cluster_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .lane_sof   (m_lane_sof),
    .jet_data   (m_jet_data),
    .object_data(m_object_data),
    .awaddr     (s_axil_awaddr),
    .awvalid    (s_axil_awvalid),
    .awready    (s_axil_awready),
    .wdata      (s_axil_wdata),
    .wstrb      (s_axil_wstrb),
    .wvalid     (s_axil_wvalid),
    .wready     (s_axil_wready)
);
