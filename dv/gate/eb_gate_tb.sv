// Reset run of a gate netlist from unknown state
`timescale 1ns / 1ps

module eb_gate_tb;

  localparam real CLOCK_PERIOD = 1.667;
  localparam int RESET_CYCLES = 16;
  localparam int RUN_CYCLES = 256;

  `include "eb_gate_dut.svh"

  int control_failures = 0;
  int cycle;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  // Inputs are held at zero from time 0, and the reset is released after
  // RESET_CYCLES edges. Every register starts unknown.
  initial begin
    rst_n = 1'b0;
    drive_idle_inputs();
    repeat (RESET_CYCLES) @(posedge clk);
    #(CLOCK_PERIOD / 4) rst_n = 1'b1;

    for (cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if (count_unknown_controls(control_failures == 0) > 0) begin
        control_failures++;
      end
    end

    $display("%0d one-bit outputs, %0d output words, %0d unknown word bits after %0d cycles",
             CONTROL_OUTPUTS, WORD_OUTPUTS, count_unknown_word_bits(1), RUN_CYCLES);
    if (control_failures > 0) begin
      $error("control outputs were unknown in %0d of %0d cycles after reset", control_failures,
             RUN_CYCLES);
    end else begin
      $display("PASS every control output known in %0d cycles after reset", RUN_CYCLES);
    end
    $finish;
  end

endmodule
