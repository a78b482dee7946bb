// Cover points of the lane lock and the align RAM
`include "eb_defs.vh"

// The cover modules of the align unit and their binds share this file.
/* verilator lint_off DECLFILENAME */

module eb_align_lock_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic [            1:0] state,
    input logic [            1:0] state_next,
    input logic                   marker_error,
    input logic [`EB_PHASE_W-1:0] skew
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  localparam logic [1:0] CHECK = 2'd1;
  localparam logic [1:0] LOCKED = 2'd2;

  wire  lock = state == CHECK && state_next == LOCKED;
  logic error_seen_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) error_seen_reg <= 1'b0;
    else if (marker_error) error_seen_reg <= 1'b1;
  end

  // Covergroups here are sampled from a clocked block, because with a clocking
  // event the simulator reads the coverpoints after the edge's register updates.
  covergroup lane_lock_cg;
    skew: coverpoint skew {bins skew[] = {[0 : 14]};}
  endgroup

  lane_lock_cg lock_cover = new;

  always @(posedge clk) if (rst_n && lock) lock_cover.sample();

  // a locked lane loses its marker, and a lane locks again after an error
  c_lock_lost :
  cover property (@(posedge clk) disable iff (!rst_n) state == LOCKED && marker_error);

  c_relock :
  cover property (@(posedge clk) disable iff (!rst_n) lock && error_seen_reg);

endmodule

module eb_align_cover (
    input logic                   clk,
    input logic                   unit_rst_n,
    input logic                   write_en,
    input logic                   write_parity,
    input logic                   write_mask,
    input logic [`EB_PHASE_W-1:0] write_channel,
    input logic [           14:0] sticky,
    input logic [            3:0] read_delay,
    input logic                   read_valid
);

  // nothing is checked before the unit's first reset
  logic reset_seen = 1'b0;
  logic rst_n;

  always_ff @(posedge clk) if (!unit_rst_n) reset_seen <= 1'b1;

  assign rst_n = unit_rst_n && reset_seen;

  // parity errors counted on a locked lane, by channel
  covergroup lane_parity_cg;
    channel: coverpoint write_channel {bins channel[] = {[0 : 14]};}
  endgroup

  lane_parity_cg parity_cover = new;

  always @(posedge clk) if (rst_n && write_en && write_parity) parity_cover.sample();

  // coarse delay of every aligned word the lane delivered in lock
  logic [3:0] delay_reg;

  always_ff @(posedge clk) delay_reg <= read_delay;

  covergroup coarse_delay_cg;
    delay: coverpoint delay_reg {bins delay[] = {[0 : 15]};}
  endgroup

  coarse_delay_cg delay_cover = new;

  always @(posedge clk) if (rst_n && read_valid) delay_cover.sample();

  // A flag that falls was cleared by software. The channel's first word written
  // after that without a mask completes the clear and unmask.
  logic [14:0] sticky_previous_reg;
  logic [14:0] cleared_reg;
  wire  [14:0] cleared_now = sticky_previous_reg & ~sticky;
  wire  [14:0] written_channel = write_en ? 15'(1) << write_channel : 15'd0;
  wire         unmasked_after_clear = |(cleared_reg & written_channel) && !write_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sticky_previous_reg <= '0;
      cleared_reg <= '0;
    end else begin
      sticky_previous_reg <= sticky;
      cleared_reg <= (cleared_reg & ~(written_channel &{15{!write_mask}})) | cleared_now;
    end
  end

  c_flag_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) |cleared_now);

  c_unmask_after_clear :
  cover property (@(posedge clk) disable iff (!rst_n) unmasked_after_clear);

endmodule

bind eb_align_lock eb_align_lock_cover u_lock_cover (
    .clk         (clk),
    .unit_rst_n  (rst_n),
    .state       (state_reg),
    .state_next  (state_next),
    .marker_error(error_now),
    .skew        (skew_reg)
);

bind eb_align eb_align_cover u_align_cover (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .write_en     (write_en_reg),
    .write_parity (write_parity_reg),
    .write_mask   (write_mask_bit),
    .write_channel(write_channel_reg),
    .sticky       (sticky_reg),
    .read_delay   (read_delay),
    .read_valid   (read_valid)
);
