// Assertions on eb_readout: each admitted accept leaves as one event, in order, with its own stamp

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_readout_order_checker #(
    parameter int QUEUE_DEPTH = 16,
    parameter int RUN_DEPTH   = 4,
    parameter int DESC_DEPTH  = 16
) (
    input logic clk,
    input logic unit_rst_n,
    input logic ports_open,

    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,

    input logic        admit_queue,
    input logic        admit_extend,
    input logic        admit_new_run,
    input logic [23:0] admit_event,
    input logic [ 7:0] admit_ecr,
    input logic [11:0] admit_crossing,
    input logic        admit_test_pulse,
    input logic [ 2:0] admit_window,
    input logic [ 2:0] admit_pre,
    input logic [ 6:0] admit_latency,
    input logic        admit_zs,
    input logic        admit_compress,

    input logic        desc_push,
    input logic        desc_space,
    input logic        desc_overflow,
    input logic        desc_data_lost,
    input logic [23:0] desc_event,
    input logic [ 7:0] desc_ecr,
    input logic [11:0] desc_crossing,
    input logic [11:0] desc_central,
    input logic [ 1:0] desc_set,
    input logic        desc_test_pulse,
    input logic [ 2:0] desc_window,
    input logic [ 2:0] desc_pre,
    input logic [ 6:0] desc_latency,
    input logic        desc_zs,
    input logic        desc_compress,
    input logic [15:0] desc_count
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

  localparam int RUN_COUNT_MAX = 65535;
  localparam int IN_FLIGHT_MAX = 2 + (1 + DESC_DEPTH + RUN_DEPTH) * RUN_COUNT_MAX + 1 + QUEUE_DEPTH;

  typedef struct packed {
    logic [23:0] event_number;
    logic [7:0]  ecr;
    logic [11:0] crossing;
    logic        test_pulse;
    logic [2:0]  window;
    logic [2:0]  pre;
    logic [6:0]  latency;
    logic        zs;
    logic        compress;
    logic        run;
  } stamp_t;

  function automatic logic header0_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:48] == 16'hEB04 && beat[47:40] == stamp.ecr && beat[39:16] == stamp.event_number &&
        beat[15:12] == 4'h0 && beat[11:0] == (stamp.run ? 12'h000 : stamp.crossing);
  endfunction

  function automatic logic header1_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[55:53] == stamp.window && beat[52:50] == stamp.pre && beat[49] == stamp.zs &&
        beat[48] == stamp.compress &&
        beat[47:40] == {1'b0, stamp.latency} && beat[32] == stamp.run && beat[35] == stamp.test_pulse &&
        beat[31] == 1'b0 && (!(beat[32] || beat[33]) || beat[30:16] == 15'h0000);
  endfunction

  function automatic logic trailer_ok(input stamp_t stamp, input logic [63:0] beat);
    return beat[63:56] == 8'hE0 && beat[47:24] == stamp.event_number && beat[48] == stamp.run &&
        beat[51] == stamp.test_pulse && (stamp.compress || beat[23:16] == 8'h00);
  endfunction

  // Stamps of the accepts in flight, oldest first. The front is the accept
  // whose event the stream is sending or will send next.
  stamp_t            waiting                                                 [$];
  stamp_t            front_reg;
  int unsigned       in_flight_reg;
  logic        [1:0] beat_reg;

  wire               transfer = m_axis_tvalid && m_axis_tready;
  wire               trailer_out = transfer && m_axis_tlast;
  wire               admitted = admit_queue || admit_extend || admit_new_run;

  // Stamps of the accepts admitted and not yet in a descriptor. A descriptor
  // stands for the next desc_count of them, numbered on from its first.
  stamp_t            undescribed                                             [$];
  logic              descriptor_ok_reg;

  function automatic logic descriptor_ok();
    stamp_t stamp;
    if (desc_count == 16'd0 || undescribed.size() < int'(desc_count)) return 1'b0;
    for (int k = 0; k < int'(desc_count); k++) begin
      stamp = undescribed[k];
      if (stamp.event_number != desc_event + 24'(k) || stamp.ecr != desc_ecr ||
          stamp.test_pulse != desc_test_pulse || stamp.window != desc_window || stamp.pre != desc_pre ||
          stamp.latency != desc_latency || stamp.zs != desc_zs || stamp.compress != desc_compress ||
          stamp.run != desc_overflow ||
          desc_crossing != (stamp.run ? 12'h000 : stamp.crossing))
        return 1'b0;
    end
    return !(desc_overflow && desc_data_lost) && (desc_overflow || desc_count == 16'd1) &&
        (!(desc_overflow || desc_data_lost) || (desc_central == 12'h000 && desc_set == 2'd0));
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      undescribed.delete();
      descriptor_ok_reg <= 1'b1;
    end else begin
      descriptor_ok_reg <= !desc_push || descriptor_ok();
      if (desc_push) begin
        for (int k = 0; k < int'(desc_count) && undescribed.size() != 0; k++)
        void'(undescribed.pop_front());
      end
      if (admitted) begin
        undescribed.push_back('{admit_event, admit_ecr, admit_crossing, admit_test_pulse,
                              admit_window, admit_pre, admit_latency, admit_zs, admit_compress,
                              admit_extend || admit_new_run});
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      waiting.delete();
      beat_reg <= 2'd0;
    end else begin
      if (trailer_out && waiting.size() != 0) void'(waiting.pop_front());
      if (admitted) begin
        waiting.push_back('{admit_event, admit_ecr, admit_crossing, admit_test_pulse, admit_window,
                          admit_pre, admit_latency, admit_zs, admit_compress,
                          admit_extend || admit_new_run});
      end
      if (transfer) beat_reg <= m_axis_tlast ? 2'd0 : (beat_reg == 2'd2 ? 2'd2 : beat_reg + 2'd1);
    end
    front_reg     <= (waiting.size() != 0) ? waiting[0] : '0;
    in_flight_reg <= waiting.size();
  end

  a_header0 :
  assert property (@(posedge clk) (transfer && beat_reg == 2'd0) |->
      (in_flight_reg != 0 && header0_ok(
      front_reg, m_axis_tdata
  )))
  else
    $error(
        "eb_readout: header beat 0 %h, accept %0d/%0d expected",
        $sampled(
            m_axis_tdata
        ),
        $sampled(
            front_reg.ecr
        ),
        $sampled(
            front_reg.event_number
        )
    );

  a_header1 :
  assert property (@(posedge clk) (transfer && beat_reg == 2'd1) |-> header1_ok(
      front_reg, m_axis_tdata
  ))
  else
    $error(
        "eb_readout: header beat 1 %h does not carry the stamp of its accept",
        $sampled(
            m_axis_tdata
        )
    );

  a_trailer :
  assert property (@(posedge clk) trailer_out |-> trailer_ok(front_reg, m_axis_tdata))
  else
    $error(
        "eb_readout: trailer %h, accept %0d/%0d expected",
        $sampled(
            m_axis_tdata
        ),
        $sampled(
            front_reg.ecr
        ),
        $sampled(
            front_reg.event_number
        )
    );

  // Central index, set and event count of the descriptors not yet sent,
  // oldest first, and the events of the oldest already sent
  typedef struct packed {
    logic [11:0] central;
    logic [1:0]  set;
    logic [15:0] count;
  } described_t;

  described_t        pushed           [$];
  described_t        pushed_front_reg;
  logic              pushed_any_reg;
  logic       [15:0] front_sent_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pushed.delete();
      front_sent_reg <= 16'd0;
    end else begin
      if (trailer_out && pushed.size() != 0) begin
        if (front_sent_reg + 16'd1 >= pushed[0].count) begin
          void'(pushed.pop_front());
          front_sent_reg <= 16'd0;
        end else begin
          front_sent_reg <= front_sent_reg + 16'd1;
        end
      end
      if (desc_push) pushed.push_back('{desc_central, desc_set, desc_count});
    end
    pushed_front_reg <= (pushed.size() != 0) ? pushed[0] : '0;
    pushed_any_reg   <= pushed.size() != 0;
  end

  a_header1_set :
  assert property (@(posedge clk) (transfer && beat_reg == 2'd1) |->
      (pushed_any_reg && m_axis_tdata[29:28] == pushed_front_reg.set &&
      m_axis_tdata[27:16] == pushed_front_reg.central))
  else
    $error(
        "eb_readout: header beat 1 %h, set %0d and central index %h of its descriptor expected",
        $sampled(
            m_axis_tdata
        ),
        $sampled(
            pushed_front_reg.set
        ),
        $sampled(
            pushed_front_reg.central
        )
    );

  // descriptors between the copy engine and the output stage
  a_descriptor :
  assert property (@(posedge clk) descriptor_ok_reg)
  else $error("eb_readout: a descriptor does not stand for the next accepts in order");

  a_push_space :
  assert property (@(posedge clk) desc_push |-> desc_space)
  else $error("eb_readout: descriptor pushed with no free slot");

  a_space_held :
  assert property (@(posedge clk) (desc_space && !desc_push) |=> desc_space)
  else $error("eb_readout: descriptor slot taken without a push");

  a_no_extra_event :
  assert property (@(posedge clk) trailer_out |-> in_flight_reg != 0)
  else $error("eb_readout: trailer sent with no accept in flight");

  a_in_flight_bound :
  assert property (@(posedge clk) in_flight_reg <= IN_FLIGHT_MAX)
  else $error("eb_readout: %0d accepts in flight", $sampled(in_flight_reg));

  a_trailer_after_headers :
  assert property (@(posedge clk) trailer_out |-> beat_reg == 2'd2)
  else $error("eb_readout: trailer without two header beats before it");

endmodule

bind eb_readout eb_readout_order_checker #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .RUN_DEPTH  (RUN_DEPTH),
    .DESC_DEPTH (DESC_DEPTH)
) u_readout_order_checker (
    .clk             (clk),
    .unit_rst_n      (rst_n),
    .ports_open      (`EB_SVA_PORTS_OPEN),
    .m_axis_tdata    (m_axis_tdata),
    .m_axis_tvalid   (m_axis_tvalid),
    .m_axis_tready   (m_axis_tready),
    .m_axis_tlast    (m_axis_tlast),
    .admit_queue     (u_accept_queue.admit_queue),
    .admit_extend    (u_accept_queue.admit_extend),
    .admit_new_run   (u_accept_queue.admit_new_run),
    .admit_event     (u_accept_queue.acc_event_reg),
    .admit_ecr       (u_accept_queue.acc_ecr_reg),
    .admit_crossing  (u_accept_queue.acc_crossing_reg),
    .admit_test_pulse(u_accept_queue.acc_test_pulse_reg),
    .admit_window    (u_accept_queue.acc_window_reg),
    .admit_pre       (u_accept_queue.acc_pre_reg),
    .admit_latency   (u_accept_queue.acc_latency_reg),
    .admit_zs        (u_accept_queue.acc_zs_reg),
    .admit_compress  (u_accept_queue.acc_compress_reg),
    .desc_push       (desc_push),
    .desc_space      (desc_space),
    .desc_overflow   (desc_overflow),
    .desc_data_lost  (desc_data_lost),
    .desc_event      (desc_event),
    .desc_ecr        (desc_ecr),
    .desc_crossing   (desc_crossing),
    .desc_central    (desc_central),
    .desc_set        (desc_set),
    .desc_test_pulse (desc_test_pulse),
    .desc_window     (desc_window),
    .desc_pre        (desc_pre),
    .desc_latency    (desc_latency),
    .desc_zs         (desc_zs),
    .desc_compress   (desc_compress),
    .desc_count      (desc_count)
);
