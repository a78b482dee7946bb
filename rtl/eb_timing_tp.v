// Test-pulse sequencer. A request arms it, and it fires at phase 0 of the
// programmed crossing, then again every spacing orbits until count pulses have
// gone. Each pulse books its internal accept, delay crossings later, in a
// register of owed accepts that shifts by one at every crossing start, so a
// later change of the delay never moves an accept already booked. Committed
// settings hold from the commit crossing on, so the decisions taken in the
// cycle of the commit already use them.
`include "eb_defs.vh"

module eb_timing_tp (
    input  wire                      clk,
    input  wire                      rst_n,
    input  wire                      request,
    input  wire                      crossing_start,
    input  wire                      to_zero,
    input  wire [`EB_CROSSING_W-1:0] crossing,
    input  wire                      commit,
    input  wire [`EB_CROSSING_W-1:0] tp_crossing,
    input  wire [               7:0] tp_delay,
    input  wire [              15:0] tp_count,
    input  wire [              15:0] tp_spacing,
    output wire                      tp_fire,
    output wire                      tp_flag,
    output wire                      internal_accept
);

  // bit k is an accept owed k+1 crossings after the coming one
  localparam OWED = 255;

  localparam [1:0] TP_IDLE = 2'd0;
  localparam [1:0] TP_ARMED = 2'd1;
  localparam [1:0] TP_DRAIN = 2'd2;

  reg [`EB_CROSSING_W-1:0] crossing_active_reg;
  reg [`EB_CROSSING_W-1:0] crossing_before_reg;
  reg [               7:0] delay_active_reg;
  reg [              15:0] count_active_reg;
  reg [              15:0] spacing_active_reg;

  reg [               1:0] state_reg;
  reg [              15:0] remaining_reg;
  reg [              15:0] orbit_wait_reg;
  reg                      fire_reg;
  reg                      flag_reg;
  reg                      accept_reg;
  reg [          OWED-1:0] owed_reg;

  // Active settings, loaded at the commit. A commit is decided only where a
  // crossing 0 starts, so crossing_before_reg needs no shadow path.
  always @(posedge clk) begin
    if (!rst_n) begin
      crossing_active_reg <= {`EB_CROSSING_W{1'b0}};
      crossing_before_reg <= {`EB_CROSSING_W{1'b1}};
      delay_active_reg <= 8'd0;
      count_active_reg <= 16'd0;
      spacing_active_reg <= 16'd0;
    end else if (commit) begin
      crossing_active_reg <= tp_crossing;
      crossing_before_reg <= tp_crossing - 1'b1;
      delay_active_reg <= tp_delay;
      count_active_reg <= tp_count;
      spacing_active_reg <= tp_spacing;
    end
  end

  // Settings of this cycle's decisions. Both candidates come from registers,
  // and the late commit only selects.
  wire [15:0] count_shadow = (tp_count == 16'd0) ? 16'd1 : tp_count;
  wire [15:0] count_active = (count_active_reg == 16'd0) ? 16'd1 : count_active_reg;
  wire [15:0] spacing_shadow = (tp_spacing == 16'd0) ? 16'd1 : tp_spacing;
  wire [15:0] spacing_active = (spacing_active_reg == 16'd0) ? 16'd1 : spacing_active_reg;
  wire target_zero_shadow = (tp_crossing == {`EB_CROSSING_W{1'b0}});
  wire target_zero_active = (crossing_active_reg == {`EB_CROSSING_W{1'b0}});
  wire delay_zero_shadow = (tp_delay == 8'd0);
  wire delay_zero_active = (delay_active_reg == 8'd0);

  wire [15:0] count_effective = commit ? count_shadow : count_active;
  wire [15:0] spacing_effective = commit ? spacing_shadow : spacing_active;
  wire target_zero = commit ? target_zero_shadow : target_zero_active;
  wire delay_zero = commit ? delay_zero_shadow : delay_zero_active;

  // Fire decision, one cycle ahead of phase 0. The target crossing is matched
  // against the current crossing, so no increment sits in front of the compare.
  wire request_taken = request && (state_reg == TP_IDLE);
  wire armed = (state_reg == TP_ARMED) || request_taken;
  wire crossing_match = to_zero ? target_zero : (crossing == crossing_before_reg);
  wire orbit_wait_done = (orbit_wait_reg == 16'd0) || (to_zero && (orbit_wait_reg == 16'd1));
  wire [15:0] orbit_wait_now = (to_zero && (orbit_wait_reg != 16'd0)) ?
      orbit_wait_reg - 1'b1 : orbit_wait_reg;
  wire fire = armed && crossing_start && crossing_match && orbit_wait_done;
  wire [15:0] remaining_now = request_taken ? count_effective : remaining_reg;

  // accept bookings, one decoder per candidate delay
  wire [OWED-1:0] slot_shadow = {{(OWED - 1) {1'b0}}, 1'b1} << (tp_delay - 1'b1);
  wire [OWED-1:0] slot_active = {{(OWED - 1) {1'b0}}, 1'b1} << (delay_active_reg - 1'b1);
  wire [OWED-1:0] booking = (fire && !delay_zero) ?
      (commit ? slot_shadow : slot_active) : {OWED{1'b0}};
  wire [OWED-1:0] owed_shifted = {1'b0, owed_reg[OWED-1:1]};
  wire owed_after_this = (owed_shifted != {OWED{1'b0}});

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= TP_IDLE;
      remaining_reg <= 16'd0;
      orbit_wait_reg <= 16'd0;
    end else begin
      case (state_reg)
        TP_IDLE: begin
          if (request_taken) begin
            state_reg <= TP_ARMED;
            remaining_reg <= count_effective;
          end
        end
        TP_ARMED: begin
          orbit_wait_reg <= orbit_wait_now;
        end
        default: begin
          if (crossing_start && !owed_after_this) begin
            state_reg <= TP_IDLE;
          end
        end
      endcase

      // a pulse overrides the state update above
      if (fire) begin
        remaining_reg <= remaining_now - 1'b1;
        if (remaining_now == 16'd1) begin
          orbit_wait_reg <= 16'd0;
          state_reg <= (delay_zero && !owed_after_this) ? TP_IDLE : TP_DRAIN;
        end else begin
          orbit_wait_reg <= spacing_effective;
          state_reg <= TP_ARMED;
        end
      end
    end
  end

  // pulse, crossing flag and accepts
  always @(posedge clk) begin
    if (!rst_n) begin
      fire_reg   <= 1'b0;
      flag_reg   <= 1'b0;
      accept_reg <= 1'b0;
      owed_reg   <= {OWED{1'b0}};
    end else begin
      fire_reg   <= fire;
      accept_reg <= crossing_start && ((fire && delay_zero) || owed_reg[0]);
      if (crossing_start) begin
        flag_reg <= fire;
        owed_reg <= owed_shifted | booking;
      end
    end
  end

  assign tp_fire = fire_reg;
  assign tp_flag = flag_reg;
  assign internal_accept = accept_reg;

endmodule
