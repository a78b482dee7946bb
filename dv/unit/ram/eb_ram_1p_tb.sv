// Unit test of eb_ram_1p in flip-flop and macro mappings
module eb_ram_1p_tb;

  localparam int CASES = 8;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flip-flops, at and under the limit
  eb_ram_1p_case #(
      .DEPTH     (16),
      .WIDTH     (32),
      .ADDR_WIDTH(4)
  ) u_flop_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  eb_ram_1p_case #(
      .DEPTH     (128),
      .WIDTH     (32),
      .ADDR_WIDTH(7)
  ) u_flop_limit (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // bunch-pattern RAM shape, one narrow macro
  eb_ram_1p_case #(
      .DEPTH     (256),
      .WIDTH     (32),
      .ADDR_WIDTH(8)
  ) u_narrow_single (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // narrow macros tiled in width and depth
  eb_ram_1p_case #(
      .DEPTH     (512),
      .WIDTH     (64),
      .ADDR_WIDTH(9)
  ) u_narrow_tiled (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // narrow macros, partial depth and a short address
  eb_ram_1p_case #(
      .DEPTH     (100),
      .WIDTH     (96),
      .ADDR_WIDTH(7)
  ) u_narrow_partial (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // small and large derandomizer shapes
  eb_ram_1p_case #(
      .DEPTH     (256),
      .WIDTH     (512),
      .ADDR_WIDTH(8)
  ) u_wide_small (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  eb_ram_1p_case #(
      .DEPTH     (512),
      .WIDTH     (1024),
      .ADDR_WIDTH(9)
  ) u_wide_large (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  // correction table and accumulator shape, two 2048x39 macros
  eb_ram_1p_case #(
      .DEPTH     (4096),
      .WIDTH     (39),
      .ADDR_WIDTH(12)
  ) u_deep_table (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  initial begin
    int total_errors;
    @(posedge clk);
    wait (&done);
    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    if (total_errors != 0) begin
      $fatal(1, "eb_ram_1p_tb: %0d read mismatches", total_errors);
    end
    $display("PASS eb_ram_1p_tb");
    $finish;
  end

  initial begin
    #1ms;
    $fatal(1, "eb_ram_1p_tb: timed out");
  end

endmodule
