// One eb_ram_1p instance under random writes, reads and idle cycles
module eb_ram_1p_case #(
    parameter int DEPTH      = 16,
    parameter int WIDTH      = 32,
    parameter int ADDR_WIDTH = 4,
    parameter int CYCLES     = 4000
) (
    input  logic clk,
    output logic done,
    output int   errors
);

  localparam bit USE_MACRO = (DEPTH * WIDTH) > 4096;

  logic                  en;
  logic                  we;
  logic [ADDR_WIDTH-1:0] addr;
  logic [     WIDTH-1:0] wr_data;
  logic [     WIDTH-1:0] rd_data;

  eb_ram_1p #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ADDR_WIDTH(ADDR_WIDTH)
  ) u_dut (
      .clk    (clk),
      .en     (en),
      .we     (we),
      .addr   (addr),
      .wr_data(wr_data),
      .rd_data(rd_data)
  );

  // Name the mapping's own storage, so that a size built the other way does
  // not compile.
  if (USE_MACRO && (WIDTH == 39)) begin : g_expect_deep
    initial
      $display(
          "%m: %0d x %0d bits in %0d row(s) of %0d-bit macros",
          DEPTH,
          WIDTH,
          $bits(
              u_dut.g_deep_macro.rd_row_reg
          ),
          $bits(
              u_dut.g_deep_macro.g_row[0].u_macro.rd_out
          )
      );
  end else if (USE_MACRO && (WIDTH % 256 == 0)) begin : g_expect_wide
    initial
      $display(
          "%m: %0d x %0d bits in %0d row(s) of %0d-bit macros",
          DEPTH,
          WIDTH,
          $bits(
              u_dut.g_macro.rd_row_reg
          ),
          $bits(
              u_dut.g_macro.g_row[0].g_column[0].g_wide.u_macro.rd_out
          )
      );
  end else if (USE_MACRO) begin : g_expect_narrow
    initial
      $display(
          "%m: %0d x %0d bits in %0d row(s) of %0d-bit macros",
          DEPTH,
          WIDTH,
          $bits(
              u_dut.g_macro.rd_row_reg
          ),
          $bits(
              u_dut.g_macro.g_row[0].g_column[0].g_narrow.u_macro.rd_out
          )
      );
  end else begin : g_expect_flop
    initial
      $display(
          "%m: %0d x %0d bits in %0d flip-flop words", DEPTH, WIDTH, $size(u_dut.g_flop.word_reg)
      );
  end

  // reference
  logic [WIDTH-1:0] expected_mem     [DEPTH];
  bit               known_mem        [DEPTH];
  logic [WIDTH-1:0] expected_rd_data;
  bit               known_rd_data;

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

  initial begin
    done = 1'b0;
    errors = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wr_data = '0;
    known_rd_data = 1'b0;
    expected_rd_data = '0;
    for (int i = 0; i < DEPTH; i++) begin
      known_mem[i] = 1'b0;
      expected_mem[i] = '0;
    end

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // stimulus
      en = ($urandom_range(99) < 75);
      we = ($urandom_range(99) < 50);
      addr = ADDR_WIDTH'($urandom_range(DEPTH - 1));
      wr_data = random_word();

      // The read issued one cycle ago must show now, after this cycle's
      // inputs have changed, and stay through writes and idle cycles.
      #1;
      if (known_rd_data && (rd_data != expected_rd_data)) begin
        errors++;
        if (errors <= 10) begin
          $error("%m: cycle %0d read data %h, expected %h", cycle, rd_data, expected_rd_data);
        end
      end

      if (en && we) begin
        expected_mem[addr] = wr_data;
        known_mem[addr] = 1'b1;
      end else if (en) begin
        expected_rd_data = expected_mem[addr];
        known_rd_data = known_mem[addr];
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
