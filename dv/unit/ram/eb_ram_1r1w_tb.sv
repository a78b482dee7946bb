// Unit test of eb_ram_1r1w in flip-flop and macro mappings
module eb_ram_1r1w_tb;

`ifdef EB_RAM_PLANT_COLLISION
  localparam bit PLANT_COLLISION = 1'b1;
`else
  localparam bit PLANT_COLLISION = 1'b0;
`endif

  localparam int CASES = 6;

  logic             clk;
  logic [CASES-1:0] done;
  int               errors[CASES];

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // flip-flops, at and under the limit
  eb_ram_1r1w_case #(
      .DEPTH     (32),
      .WIDTH     (16),
      .ADDR_WIDTH(5)
  ) u_flop_small (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  eb_ram_1r1w_case #(
      .DEPTH     (64),
      .WIDTH     (64),
      .ADDR_WIDTH(6)
  ) u_flop_limit (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  // one macro
  eb_ram_1r1w_case #(
      .DEPTH          (128),
      .WIDTH          (64),
      .ADDR_WIDTH     (7),
      .PLANT_COLLISION(PLANT_COLLISION)
  ) u_macro_single (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  // macros tiled in width and depth, with partial tiles
  eb_ram_1r1w_case #(
      .DEPTH     (300),
      .WIDTH     (100),
      .ADDR_WIDTH(9)
  ) u_macro_tiled (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  // align RAM shape
  eb_ram_1r1w_case #(
      .DEPTH     (480),
      .WIDTH     (16),
      .ADDR_WIDTH(9)
  ) u_macro_deep (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  // address narrower than the macro's
  eb_ram_1r1w_case #(
      .DEPTH     (64),
      .WIDTH     (128),
      .ADDR_WIDTH(6)
  ) u_macro_shallow (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  initial begin
    int total_errors;
    @(posedge clk);
    wait (&done);
    total_errors = 0;
    foreach (errors[i]) total_errors += errors[i];
    if (total_errors != 0) begin
      $fatal(1, "eb_ram_1r1w_tb: %0d read mismatches", total_errors);
    end
    $display("PASS eb_ram_1r1w_tb");
    $finish;
  end

  initial begin
    #10ms;
    $fatal(1, "eb_ram_1r1w_tb: timed out");
  end

endmodule
