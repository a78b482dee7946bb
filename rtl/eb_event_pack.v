`include "eb_defs.vh"

// Halfword packer and stream buffer of the readout. Records of up to nine
// halfwords are appended to a 16-halfword line and leave four at a time as
// 64-bit beats, with the first halfword in bits 63:48, and a flush pads the
// last beat with zero halfwords. Header and trailer beats bypass the line,
// and so do the beats of compressed records, which come already packed.
// All beats pass a four-entry shift buffer whose head drives the AXI4-Stream
// outputs.
module eb_event_pack (
    input wire clk,
    input wire rst_n,

    input  wire         rec_valid,
    output wire         rec_ready,
    input  wire [143:0] rec_data,
    input  wire [  3:0] rec_length,
    input  wire         flush,

    input  wire                  beat_valid,
    output wire                  beat_ready,
    input  wire [`EB_AXIS_W-1:0] beat_data,
    input  wire                  beat_last,

    input  wire                  code_valid,
    output wire                  code_ready,
    input  wire [`EB_AXIS_W-1:0] code_data,
    output wire                  code_room,

    output wire pack_empty,
    output wire pack_beat,

    output wire [`EB_AXIS_W-1:0] m_axis_tdata,
    output wire                  m_axis_tvalid,
    input  wire                  m_axis_tready,
    output wire                  m_axis_tlast
);

  localparam HW = 16;
  localparam LANES = 16;
  localparam REC_HW = 9;
  localparam BEAT_HW = 4;
  localparam FIFO_DEPTH = 4;
  localparam [2:0] ROOM_LIMIT = FIFO_DEPTH - 2;
  localparam [4:0] TAKE_LIMIT = LANES - REC_HW;
  localparam [4:0] BEAT_LANES = BEAT_HW;

  // halfword line, lane 0 in the top bits
  reg [LANES*HW-1:0] line_reg;
  reg [4:0] fill_reg;

  // stream buffer
  reg [`EB_AXIS_W:0] fifo_entry_reg[0:FIFO_DEPTH-1];
  reg [2:0] fifo_count_reg;

  wire fifo_ready = (fifo_count_reg != FIFO_DEPTH);
  wire fifo_pop = (fifo_count_reg != 3'd0) && m_axis_tready;

  // line control
  wire                line_pop = fifo_ready && !beat_valid && ((fill_reg >= BEAT_LANES) || (flush && (fill_reg != 5'd0)));
  wire [         4:0] fill_after = line_pop ? ((fill_reg >= BEAT_LANES) ? fill_reg - BEAT_LANES : 5'd0) : fill_reg;
  wire take = rec_valid && (fill_after <= TAKE_LIMIT);
  wire [4:0] fill_next = fill_after + (take ? {1'b0, rec_length} : 5'd0);

  // packed beat, lanes past the fill zeroed for the last beat of an event
  wire [`EB_AXIS_W-1:0] line_beat = {
    (fill_reg > 5'd0) ? line_reg[LANES*HW-1-:HW] : {HW{1'b0}},
    (fill_reg > 5'd1) ? line_reg[(LANES-1)*HW-1-:HW] : {HW{1'b0}},
    (fill_reg > 5'd2) ? line_reg[(LANES-2)*HW-1-:HW] : {HW{1'b0}},
    (fill_reg > 5'd3) ? line_reg[(LANES-3)*HW-1-:HW] : {HW{1'b0}}
  };

  // The record is written from lane fill_after on. Lanes behind it may hold
  // stale halfwords, which the fill count hides.
  wire [LANES*HW-1:0] line_shifted = line_pop ? (line_reg << (BEAT_HW * HW)) : line_reg;
  wire [LANES*HW-1:0] record_line = {rec_data, {((LANES - REC_HW) * HW) {1'b0}}} >> (fill_after * HW);
  wire [LANES*HW-1:0] record_mask = {(LANES * HW) {1'b1}} >> (fill_after * HW);

  always @(posedge clk) begin
    line_reg <= take ? ((line_shifted & ~record_mask) | record_line) : line_shifted;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg <= 5'd0;
    end else begin
      fill_reg <= fill_next;
    end
  end

  // Code beats wait while the line holds halfwords. Their ready comes from
  // registers only, because the code packer turns it into its hold.
  wire code_take = fifo_ready && !beat_valid && (fill_reg == 5'd0);
  wire code_push = code_valid && code_take;

  // code_ready of the next cycle, from registers. With two entries free the
  // FIFO is not full after one more push, and an empty line with no record
  // offered stays empty. The caller must also keep header and trailer beats
  // away in that cycle.
  wire code_room_next = (fifo_count_reg <= ROOM_LIMIT) && (fill_reg == 5'd0) && !rec_valid;

  // stream buffer, shifted towards entry 0 on every transfer
  wire push = line_pop || (beat_valid && fifo_ready) || code_push;
  wire [`EB_AXIS_W:0] push_entry = beat_valid ? {beat_last, beat_data} :
      (line_pop ? {1'b0, line_beat} : {1'b0, code_data});
  wire [2:0] push_slot = fifo_count_reg - {2'b00, fifo_pop};

  genvar entry;
  generate
    for (entry = 0; entry < FIFO_DEPTH; entry = entry + 1) begin : g_fifo
      localparam [2:0] SLOT = entry;
      wire [`EB_AXIS_W:0] entry_behind;

      if (entry < FIFO_DEPTH - 1) begin : g_inner
        assign entry_behind = fifo_entry_reg[entry+1];
      end else begin : g_tail
        assign entry_behind = fifo_entry_reg[entry];
      end

      always @(posedge clk) begin
        if (push && (push_slot == SLOT)) begin
          fifo_entry_reg[entry] <= push_entry;
        end else if (fifo_pop) begin
          fifo_entry_reg[entry] <= entry_behind;
        end
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_count_reg <= 3'd0;
    end else begin
      fifo_count_reg <= fifo_count_reg + {2'b00, push} - {2'b00, fifo_pop};
    end
  end

  assign rec_ready     = (fill_after <= TAKE_LIMIT);
  assign beat_ready    = fifo_ready;
  assign pack_empty    = (fill_reg == 5'd0);
  assign pack_beat     = line_pop || code_push;
  assign code_ready    = code_take;
  assign code_room     = code_room_next;

  assign m_axis_tdata  = fifo_entry_reg[0][`EB_AXIS_W-1:0];
  // The FIFO words have no reset, so TLAST is qualified to be known after reset.
  assign m_axis_tlast  = m_axis_tvalid & fifo_entry_reg[0][`EB_AXIS_W];
  assign m_axis_tvalid = (fifo_count_reg != 3'd0);

endmodule
