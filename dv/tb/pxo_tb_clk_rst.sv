// Testbench clock and reset

module pxo_tb_clk_rst
  import pxo_tb_pkg::*;
(
    output logic clk,
    output logic rst_n
);

  longint cycle;
  longint release_cycle;
  int unsigned resets;

  // Run the clock from time zero
  // Reset falls just after time zero so that every flop sees its asynchronous reset edge,
  // whatever random value the simulator gave it at start.
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    #(1ps);
    rst_n = 1'b0;
    cycle = 0;
    release_cycle = 0;
    resets = 0;
    forever begin
      #(CLK_LOW_PS * 1ps);
      clk = 1'b1;
      cycle++;
      #(CLK_HIGH_PS * 1ps);
      clk = 1'b0;
    end
  end

  // Assert at once, wherever the clock is
  task automatic assert_reset(input int unsigned offset_ps);
    #(offset_ps * 1ps);
    rst_n = 1'b0;
    resets++;
    $display("[%0d] reset: rst_n asserted", cycle);
  endtask

  // Release just after a falling edge, after the given number of cycles
  task automatic release_reset(input int unsigned cycles);
    repeat (cycles) @(negedge clk);
    #(CLK_LOW_PS / 2 * 1ps);
    rst_n = 1'b1;
    release_cycle = cycle;
    $display("[%0d] reset: rst_n released", cycle);
  endtask

  task automatic pulse(input int unsigned offset_ps, input int unsigned cycles);
    assert_reset(offset_ps);
    release_reset(cycles);
  endtask

  // Rising edges since the release
  function automatic longint since_release();
    return cycle - release_cycle;
  endfunction

endmodule
