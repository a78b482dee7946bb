// Assertions on eb_readout: stream handshake, FIFO bounds and event order

// port gate of the chip, absent in a unit testbench
`ifndef EB_SVA_PORTS_OPEN
`define EB_SVA_PORTS_OPEN 1'b1
`endif

module eb_readout_checker #(
    parameter int QUEUE_DEPTH  = 16,
    parameter int RUN_DEPTH    = 4,
    parameter int DESC_DEPTH   = 16,
    parameter int DERAND_DEPTH = 512
) (
    input logic clk,
    input logic unit_rst_n,
    input logic ports_open,

    input logic [63:0] m_axis_tdata,
    input logic        m_axis_tvalid,
    input logic        m_axis_tready,
    input logic        m_axis_tlast,
    input logic        busy,
    input logic        event_sent,

    input logic        admit_queue,
    input logic        admit_extend,
    input logic        admit_new_run,
    input logic        admit_lost,
    input logic [23:0] admit_event,
    input logic [ 7:0] admit_ecr,
    input logic [ 7:0] queue_count,
    input logic [ 7:0] run_fill,
    input logic [ 7:0] order_count,
    input logic        queue_pop,
    input logic        run_pop,

    input logic        desc_push,
    input logic        desc_pop,
    input logic [ 7:0] desc_fill,
    input logic [15:0] free_words,
    input logic [15:0] used_words,
    input logic        copy_wr_valid,
    input logic        rd_grant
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

  // stream handshake
  a_tvalid_held :
  assert property (@(posedge clk) (m_axis_tvalid && !m_axis_tready) |=> m_axis_tvalid)
  else $error("eb_readout: TVALID dropped without TREADY");

  a_tdata_stable :
  assert property (@(posedge clk) (m_axis_tvalid && !m_axis_tready) |=> ($stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  )))
  else $error("eb_readout: TDATA or TLAST changed while waiting for TREADY");

  // the unit shows its reset state from the cycle after a reset cycle
  a_reset_outputs :
  assert property (@(posedge clk) disable iff (1'b0) !unit_rst_n |=> (!m_axis_tvalid && busy))
  else $error("eb_readout: TVALID high or busy low after reset");

  // queue, run FIFO and order FIFO bounds
  a_queue_no_overflow :
  assert property (@(posedge clk) admit_queue |-> (int'(queue_count) < QUEUE_DEPTH))
  else $error("eb_readout: accept queue written while full");

  a_queue_no_underflow :
  assert property (@(posedge clk) queue_pop |-> (queue_count != 0))
  else $error("eb_readout: accept queue read while empty");

  a_run_no_overflow :
  assert property (@(posedge clk) admit_new_run |-> (int'(run_fill) < RUN_DEPTH))
  else $error("eb_readout: run FIFO written while full");

  a_run_no_underflow :
  assert property (@(posedge clk) run_pop |-> (run_fill != 0))
  else $error("eb_readout: run FIFO read while empty");

  a_order_matches :
  assert property (@(posedge clk) order_count == queue_count + run_fill)
  else
    $error(
        "eb_readout: order FIFO holds %0d items, queue and runs %0d",
        order_count,
        queue_count + run_fill
    );

  a_one_admission :
  assert property (@(posedge clk) $onehot0({admit_queue, admit_extend, admit_new_run, admit_lost}))
  else $error("eb_readout: accept admitted twice");

  a_one_pop :
  assert property (@(posedge clk) !(queue_pop && run_pop))
  else $error("eb_readout: queue and run popped together");

  // descriptors and derandomizer space
  a_desc_no_overflow :
  assert property (@(posedge clk) (desc_push && !desc_pop) |-> (int'(desc_fill) < DESC_DEPTH))
  else $error("eb_readout: descriptor FIFO written while full");

  a_desc_no_underflow :
  assert property (@(posedge clk) desc_pop |-> (desc_fill != 0))
  else $error("eb_readout: descriptor FIFO read while empty");

  a_space_sum :
  assert property (@(posedge clk) (int'(free_words) + int'(used_words)) == DERAND_DEPTH)
  else $error("eb_readout: derandomizer free %0d and used %0d words", free_words, used_words);

  a_space_bound :
  assert property (@(posedge clk) int'(used_words) <= DERAND_DEPTH)
  else $error("eb_readout: derandomizer over-reserved, %0d words", used_words);

  a_copy_priority :
  assert property (@(posedge clk) !(copy_wr_valid && rd_grant))
  else $error("eb_readout: derandomizer read granted during a copy write");

  // Every admitted accept leaves as one event, in accept order, with its own
  // event number and ECR count. Events of a run carry consecutive numbers,
  // which are the numbers of the accepts counted in it.
  typedef struct packed {
    logic [23:0] event_number;
    logic [7:0]  ecr;
  } accept_t;

  accept_t pending[$];
  logic    header_next;
  logic [7:0] header_ecr;

  always @(posedge clk) begin
    if (!rst_n) begin
      pending.delete();
      header_next <= 1'b1;
    end else begin
      if (m_axis_tvalid && m_axis_tready) begin
        if (header_next) begin
          header_ecr <= m_axis_tdata[47:40];
        end
        header_next <= m_axis_tlast;
        if (m_axis_tlast) begin
          if (pending.size() == 0) begin
            $error("eb_readout: event %0d sent without an accept", m_axis_tdata[47:24]);
          end else begin
            if ((pending[0].event_number != m_axis_tdata[47:24]) || (pending[0].ecr != header_ecr)) begin
              $error("eb_readout: event %0d/%0d sent, accept %0d/%0d expected", header_ecr,
                     m_axis_tdata[47:24], pending[0].ecr, pending[0].event_number);
            end
            void'(pending.pop_front());
          end
        end
      end
      if (admit_queue || admit_extend || admit_new_run) begin
        pending.push_back('{admit_event, admit_ecr});
      end
    end
  end

  a_sent_after_trailer :
  assert property (@(posedge clk) event_sent |-> $past(
      m_axis_tvalid && m_axis_tready && m_axis_tlast
  ))
  else $error("eb_readout: event_sent without a trailer");

endmodule

bind eb_readout eb_readout_checker #(
    .QUEUE_DEPTH (QUEUE_DEPTH),
    .RUN_DEPTH   (RUN_DEPTH),
    .DESC_DEPTH  (DESC_DEPTH),
    .DERAND_DEPTH(DERAND_DEPTH)
) u_readout_checker (
    .clk          (clk),
    .unit_rst_n   (rst_n),
    .ports_open   (`EB_SVA_PORTS_OPEN),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .busy         (busy),
    .event_sent   (event_sent),
    .admit_queue  (u_accept_queue.admit_queue),
    .admit_extend (u_accept_queue.admit_extend),
    .admit_new_run(u_accept_queue.admit_new_run),
    .admit_lost   (u_accept_queue.admit_lost),
    .admit_event  (u_accept_queue.acc_event_reg),
    .admit_ecr    (u_accept_queue.acc_ecr_reg),
    .queue_count  (8'(u_accept_queue.queue_count_reg)),
    .run_fill     (8'(u_accept_queue.run_fill_reg)),
    .order_count  (8'(u_accept_queue.order_count_reg)),
    .queue_pop    (u_accept_queue.queue_pop),
    .run_pop      (u_accept_queue.run_pop),
    .desc_push    (u_event_out.desc_push),
    .desc_pop     (u_event_out.desc_pop),
    .desc_fill    (8'(u_event_out.desc_fill_reg)),
    .free_words   (16'(u_derand.free_words_reg)),
    .used_words   (16'(u_derand.used_words_reg)),
    .copy_wr_valid(u_derand.copy_wr_valid),
    .rd_grant     (u_derand.rd_grant)
);
