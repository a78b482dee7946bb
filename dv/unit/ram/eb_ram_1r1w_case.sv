// One eb_ram_1r1w instance under random masked writes and reads
module eb_ram_1r1w_case #(
    parameter int DEPTH           = 32,
    parameter int WIDTH           = 16,
    parameter int ADDR_WIDTH      = 5,
    parameter int CYCLES          = 4000,
    parameter bit PLANT_COLLISION = 1'b0
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  logic                  wr_en;
  logic [ADDR_WIDTH-1:0] wr_addr;
  logic [     WIDTH-1:0] wr_data;
  logic [     WIDTH-1:0] wr_mask;
  logic                  rd_en;
  logic [ADDR_WIDTH-1:0] rd_addr;
  logic [     WIDTH-1:0] rd_data;

  eb_ram_1r1w #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr),
      .wr_data(wr_data),
      .wr_mask(wr_mask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr),
      .rd_data(rd_data)
  );

  // Name the mapping's own storage, so that a size built the other way does
  // not compile.
  if (USE_MACRO) begin : g_expect_macro
    initial
      $display(
          "%m: %0d x %0d bits in %0d row(s) of macros",
          DEPTH,
          WIDTH,
          $bits(
              u_dut.g_macro.rd_row_reg
          )
      );
  end else begin : g_expect_flop
    initial
      $display(
          "%m: %0d x %0d bits in %0d flip-flop words", DEPTH, WIDTH, $size(u_dut.g_flop.word_reg)
      );
  end

  // reference
  logic [WIDTH-1:0] expected_mem[DEPTH];
  logic [WIDTH-1:0] known_mem   [DEPTH];
  logic [WIDTH-1:0] expected_rd_data;
  logic [WIDTH-1:0] known_rd_data;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    logic [   31:0] chunk;
    chunk = '0;
    for (int i = 0; i < WIDTH; i++) begin
      if (i % 32 == 0) chunk = $urandom();
      word[i] = chunk[i%32];
    end
    return word;
  endfunction

  function automatic logic [WIDTH-1:0] random_mask();
    case ($urandom_range(
        3
    ))
      0: return '1;
      1: return '0;
      default: return random_word();
    endcase
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    wr_en = 1'b0;
    wr_addr = '0;
    wr_data = '0;
    wr_mask = '0;
    rd_en = 1'b0;
    rd_addr = '0;
    known_rd_data = '0;
    expected_rd_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      known_mem[i] = '0;
      expected_mem[i] = '0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // stimulus
      wr_en   = ($urandom_range(99) < 60);
      wr_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_data = random_word();
      wr_mask = random_mask();
      rd_en   = ($urandom_range(99) < 50);
      rd_addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      if (PLANT_COLLISION && (cycle == CYCLES / 2)) begin
        wr_en   = 1'b1;
        rd_en   = 1'b1;
        rd_addr = wr_addr;
        $display("%m: planting a same-word read and write at word %0d", rd_addr);
      end else if (wr_en && rd_en && (rd_addr == wr_addr)) begin
        if (DEPTH > 1) begin
          rd_addr = ADDR_WIDTH'((int'(rd_addr) + 1) % DEPTH);
        end else begin
          rd_en = 1'b0;
        end
      end

      // The read issued one cycle ago must show now, after this cycle's
      // inputs have changed, and stay until the next read.
      #1;
      if (((rd_data ^ expected_rd_data) & known_rd_data) != '0) begin
        errors++;
        if (errors <= 10) begin
          $error("%m: cycle %0d read data %h, expected %h under known bits %h", cycle, rd_data,
                 expected_rd_data, known_rd_data);
        end
      end

      if (rd_en) begin
        expected_rd_data = expected_mem[rd_addr];
        known_rd_data = known_mem[rd_addr];
        if (wr_en && (wr_addr == rd_addr)) begin
          known_rd_data = '0;
        end
      end
      if (wr_en) begin
        expected_mem[wr_addr] = (expected_mem[wr_addr] & ~wr_mask) | (wr_data & wr_mask);
        known_mem[wr_addr] = known_mem[wr_addr] | wr_mask;
      end
    end

    @(negedge clk);
    wr_en = 1'b0;
    rd_en = 1'b0;
    done  = 1'b1;
  end

endmodule
