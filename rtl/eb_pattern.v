// Bunch-pattern RAM of the timing unit: two banks of 4,096 empty-crossing
// bits in one single-port macro, bank select in address bit 7. After reset
// the port clears both banks. Software reads and writes the shadow bank, a
// commit swaps the banks and the new active bank is then copied into the new
// shadow bank in idle port cycles. The word of the coming 32 crossings is
// prefetched at the start of every group of 32 crossings, and the word of
// crossing 0 is read in the cycle before every crossing 0 from the bank that
// is active there, so its bit 0 is taken straight from the RAM output.
`include "eb_defs.vh"

module eb_pattern (
    input  wire                      clk,
    input  wire                      rst_n,
    // timing counters
    input  wire                      crossing_start,
    input  wire                      to_zero,
    input  wire [`EB_CROSSING_W-1:0] next_crossing,
    input  wire                      commit_swap,
    input  wire                      request_block,
    // software request port
    input  wire                      bp_req_valid,
    output wire                      bp_req_ready,
    input  wire                      bp_req_write,
    input  wire [               6:0] bp_req_addr,
    input  wire [              31:0] bp_req_wdata,
    input  wire [               3:0] bp_req_wstrb,
    output wire                      bp_rsp_valid,
    output wire [              31:0] bp_rsp_rdata,
    // status
    output wire                      empty,
    output wire                      pattern_busy,
    output wire                      write_busy
);

  localparam RAM_DEPTH = 256;
  localparam RAM_ADDR_W = 8;
  localparam WORD_W = 32;
  localparam WORD_ADDR_W = 7;
  localparam [WORD_ADDR_W-1:0] LAST_WORD = 7'd127;
  localparam [RAM_ADDR_W-1:0] LAST_RAM_WORD = 8'd255;

  // software request states
  localparam [1:0] OP_IDLE = 2'd0;
  localparam [1:0] OP_READ = 2'd1;
  localparam [1:0] OP_CAPTURE = 2'd2;
  localparam [1:0] OP_WRITE = 2'd3;

  // copy-back states
  localparam [1:0] COPY_IDLE = 2'd0;
  localparam [1:0] COPY_READ = 2'd1;
  localparam [1:0] COPY_CAPTURE = 2'd2;
  localparam [1:0] COPY_WRITE = 2'd3;

  reg active_bank_reg;
  reg clear_running_reg;
  reg [RAM_ADDR_W-1:0] clear_addr_reg;

  reg [WORD_W-1:0] word_reg;
  reg [WORD_W-1:0] next_word_reg;
  reg empty_reg;
  reg urgent_done_reg;
  reg prefetch_pending_reg;
  reg [WORD_ADDR_W-1:0] prefetch_addr_reg;
  reg prefetch_done_reg;

  reg [1:0] op_state_reg;
  reg op_write_reg;
  reg op_bank_reg;
  reg [WORD_ADDR_W-1:0] op_addr_reg;
  reg [WORD_W-1:0] op_wdata_reg;
  reg [WORD_W-1:0] op_bit_mask_reg;
  reg rsp_valid_reg;
  reg [WORD_W-1:0] rsp_rdata_reg;

  reg [1:0] copy_state_reg;
  reg [WORD_ADDR_W-1:0] copy_addr_reg;
  reg [WORD_W-1:0] copy_data_reg;

  wire [WORD_W-1:0] ram_rd_data;

  // port arbitration: clear, crossing-0 fetch, prefetch, software, copy-back
  wire urgent_fetch = to_zero && !clear_running_reg;
  wire bank_at_zero = active_bank_reg ^ commit_swap;
  wire prefetch_grant = prefetch_pending_reg && !clear_running_reg && !urgent_fetch;
  wire op_wants_port = (op_state_reg == OP_READ) || (op_state_reg == OP_WRITE);
  wire op_grant = op_wants_port && !clear_running_reg && !urgent_fetch && !prefetch_pending_reg;
  wire copy_wants_port = (copy_state_reg != COPY_IDLE);
  wire copy_writes = (copy_state_reg == COPY_CAPTURE) || (copy_state_reg == COPY_WRITE);
  wire copy_grant = copy_wants_port && !clear_running_reg && !urgent_fetch &&
      !prefetch_pending_reg && !op_wants_port;

  reg ram_en;
  reg ram_we;
  reg [RAM_ADDR_W-1:0] ram_addr;
  reg [WORD_W-1:0] ram_wr_data;

  always @(*) begin
    ram_en = 1'b1;
    ram_we = 1'b0;
    ram_addr = {RAM_ADDR_W{1'b0}};
    ram_wr_data = {WORD_W{1'b0}};
    if (clear_running_reg) begin
      ram_we   = 1'b1;
      ram_addr = clear_addr_reg;
    end else if (urgent_fetch) begin
      ram_addr = {bank_at_zero, {WORD_ADDR_W{1'b0}}};
    end else if (prefetch_grant) begin
      ram_addr = {active_bank_reg, prefetch_addr_reg};
    end else if (op_grant) begin
      ram_we = (op_state_reg == OP_WRITE);
      ram_addr = {op_bank_reg, op_addr_reg};
      ram_wr_data = op_wdata_reg;
    end else if (copy_grant) begin
      ram_we = copy_writes;
      ram_addr = {copy_writes ? !active_bank_reg : active_bank_reg, copy_addr_reg};
      ram_wr_data = (copy_state_reg == COPY_CAPTURE) ? ram_rd_data : copy_data_reg;
    end else begin
      ram_en = 1'b0;
    end
  end

  eb_ram_1p #(
      .DEPTH     (RAM_DEPTH),
      .WIDTH     (WORD_W),
      .ADDR_WIDTH(RAM_ADDR_W)
  ) u_ram (
      .clk    (clk),
      .en     (ram_en),
      .we     (ram_we),
      .addr   (ram_addr),
      .wr_data(ram_wr_data),
      .rd_data(ram_rd_data)
  );

  // clear after reset
  always @(posedge clk) begin
    if (!rst_n) begin
      clear_running_reg <= 1'b1;
      clear_addr_reg <= {RAM_ADDR_W{1'b0}};
    end else if (clear_running_reg) begin
      clear_addr_reg <= clear_addr_reg + 1'b1;
      if (clear_addr_reg == LAST_RAM_WORD) begin
        clear_running_reg <= 1'b0;
      end
    end
  end

  // bank select
  always @(posedge clk) begin
    if (!rst_n) begin
      active_bank_reg <= 1'b0;
    end else if (commit_swap) begin
      active_bank_reg <= !active_bank_reg;
    end
  end

  // empty bit of the coming crossings
  always @(posedge clk) begin
    if (!rst_n) begin
      word_reg <= {WORD_W{1'b0}};
      next_word_reg <= {WORD_W{1'b0}};
      empty_reg <= 1'b0;
      urgent_done_reg <= 1'b0;
      prefetch_pending_reg <= 1'b0;
      prefetch_addr_reg <= {WORD_ADDR_W{1'b0}};
      prefetch_done_reg <= 1'b0;
    end else if (clear_running_reg) begin
      // The RAM holds zeros once the clear ends, so the zero words kept here
      // stay correct until the first fetch.
      word_reg <= {WORD_W{1'b0}};
      next_word_reg <= {WORD_W{1'b0}};
      empty_reg <= 1'b0;
      urgent_done_reg <= 1'b0;
      prefetch_pending_reg <= 1'b0;
      prefetch_done_reg <= 1'b0;
    end else begin
      urgent_done_reg   <= urgent_fetch;
      prefetch_done_reg <= prefetch_grant;

      if (prefetch_grant) begin
        prefetch_pending_reg <= 1'b0;
      end
      if (crossing_start && (next_crossing[4:0] == 5'd0)) begin
        prefetch_pending_reg <= 1'b1;
        prefetch_addr_reg <= next_crossing[`EB_CROSSING_W-1:5] + 1'b1;
      end

      if (prefetch_done_reg) begin
        next_word_reg <= ram_rd_data;
      end

      if (urgent_done_reg) begin
        word_reg  <= ram_rd_data;
        empty_reg <= ram_rd_data[0];
      end else if (crossing_start && !to_zero) begin
        if (next_crossing[4:0] == 5'd0) begin
          word_reg  <= next_word_reg;
          empty_reg <= next_word_reg[0];
        end else begin
          empty_reg <= word_reg[next_crossing[4:0]];
        end
      end
    end
  end

  assign empty = urgent_done_reg ? ram_rd_data[0] : empty_reg;

  // software requests on the shadow bank
  wire op_accept = bp_req_valid && bp_req_ready;
  wire [WORD_W-1:0] strobe_bits = {
    {8{bp_req_wstrb[3]}}, {8{bp_req_wstrb[2]}}, {8{bp_req_wstrb[1]}}, {8{bp_req_wstrb[0]}}
  };

  always @(posedge clk) begin
    if (!rst_n) begin
      op_state_reg <= OP_IDLE;
      op_write_reg <= 1'b0;
      op_bank_reg <= 1'b0;
      op_addr_reg <= {WORD_ADDR_W{1'b0}};
      op_wdata_reg <= {WORD_W{1'b0}};
      op_bit_mask_reg <= {WORD_W{1'b0}};
      rsp_valid_reg <= 1'b0;
      rsp_rdata_reg <= {WORD_W{1'b0}};
    end else begin
      rsp_valid_reg <= 1'b0;
      case (op_state_reg)
        OP_IDLE: begin
          if (op_accept) begin
            op_write_reg <= bp_req_write;
            op_bank_reg <= !active_bank_reg;
            op_addr_reg <= bp_req_addr;
            op_wdata_reg <= bp_req_wdata;
            op_bit_mask_reg <= strobe_bits;
            if (bp_req_write && (bp_req_wstrb == 4'hF)) begin
              op_state_reg <= OP_WRITE;
            end else if (bp_req_write && (bp_req_wstrb == 4'h0)) begin
              rsp_valid_reg <= 1'b1;
              rsp_rdata_reg <= {WORD_W{1'b0}};
            end else begin
              op_state_reg <= OP_READ;
            end
          end
        end
        OP_READ: begin
          if (op_grant) begin
            op_state_reg <= OP_CAPTURE;
          end
        end
        OP_CAPTURE: begin
          // read-modify-write merge for partial strobes
          if (op_write_reg) begin
            op_wdata_reg <= (ram_rd_data & ~op_bit_mask_reg) | (op_wdata_reg & op_bit_mask_reg);
            op_state_reg <= OP_WRITE;
          end else begin
            rsp_valid_reg <= 1'b1;
            rsp_rdata_reg <= ram_rd_data;
            op_state_reg  <= OP_IDLE;
          end
        end
        default: begin
          if (op_grant) begin
            rsp_valid_reg <= 1'b1;
            rsp_rdata_reg <= {WORD_W{1'b0}};
            op_state_reg  <= OP_IDLE;
          end
        end
      endcase
    end
  end

  // Copy-back of the active bank into the shadow bank after a swap. The write
  // takes the RAM output directly in the cycle after the read when it gets
  // the port, and the captured word otherwise.
  always @(posedge clk) begin
    if (!rst_n) begin
      copy_state_reg <= COPY_IDLE;
      copy_addr_reg  <= {WORD_ADDR_W{1'b0}};
      copy_data_reg  <= {WORD_W{1'b0}};
    end else begin
      case (copy_state_reg)
        COPY_IDLE: begin
          if (commit_swap) begin
            copy_state_reg <= COPY_READ;
            copy_addr_reg  <= {WORD_ADDR_W{1'b0}};
          end
        end
        COPY_READ: begin
          if (copy_grant) begin
            copy_state_reg <= COPY_CAPTURE;
          end
        end
        default: begin
          if (copy_state_reg == COPY_CAPTURE) begin
            copy_data_reg <= ram_rd_data;
          end
          if (copy_grant) begin
            copy_addr_reg  <= copy_addr_reg + 1'b1;
            copy_state_reg <= (copy_addr_reg == LAST_WORD) ? COPY_IDLE : COPY_READ;
          end else begin
            copy_state_reg <= COPY_WRITE;
          end
        end
      endcase
    end
  end

  // request port and status
  assign bp_req_ready = (op_state_reg == OP_IDLE) && !clear_running_reg &&
      (copy_state_reg == COPY_IDLE) && !request_block;
  assign bp_rsp_valid = rsp_valid_reg;
  assign bp_rsp_rdata = rsp_rdata_reg;

  assign pattern_busy = clear_running_reg || (copy_state_reg != COPY_IDLE);
  // A write taken in the cycle before a boundary also defers the commit, so
  // that it lands in the bank it was meant for before the copy-back reads it.
  assign write_busy = ((op_state_reg != OP_IDLE) && op_write_reg) || (op_accept && bp_req_write);

endmodule
