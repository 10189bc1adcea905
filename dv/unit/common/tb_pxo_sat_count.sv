// Saturating counter testbench

module tb_pxo_sat_count;

  localparam int unsigned WIDTH = 3;
  localparam int unsigned CYCLES = 4000;
  localparam logic [WIDTH-1:0] COUNT_MAX = '1;

  logic             clk;
  logic             rst_n;
  logic             clear;
  logic             increment;
  logic [WIDTH-1:0] count;
  int unsigned      expected;
  int unsigned      checks;
  int unsigned      errors;
  int unsigned      held_at_max;
  int unsigned      clears_at_max;
  string            test_name;

  pxo_sat_count #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .increment(increment),
      .count    (count)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Compare with a counter that stops at the largest value
  task automatic compare(input string when);
    checks++;
    if (count !== WIDTH'(expected)) begin
      errors++;
      $display("FAIL: count %0d, expected %0d %s at %0t", count, expected, when, $time);
    end
  endtask

  // Drive random clears and increments, mostly increments so that the count saturates
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pxo_sat_count";
    checks = 0;
    errors = 0;
    held_at_max = 0;
    clears_at_max = 0;
    expected = 0;
    clear = 1'b0;
    increment = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    compare("in reset");
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      clear = ($urandom_range(31, 0) == 0);
      increment = ($urandom_range(3, 0) != 0);
      if (clear && count == COUNT_MAX) clears_at_max++;
      if (!clear && increment && count == COUNT_MAX) held_at_max++;
      if (clear) begin
        expected = 0;
      end else if (increment && expected < 2 ** WIDTH - 1) begin
        expected++;
      end
      @(posedge clk);
      #1;
      compare($sformatf("after clear %b increment %b", clear, increment));
      if (cycle % 1000 == 999) $display("progress: %0d cycles, %0d checks", cycle + 1, checks);
    end

    // A reset in the middle of a count returns it to zero
    @(negedge clk);
    rst_n = 1'b0;
    expected = 0;
    #1;
    compare("after an asynchronous reset");
    rst_n = 1'b1;
    $display("saturated increments %0d, clears at the largest value %0d", held_at_max,
             clears_at_max);
    if (errors == 0 && checks > CYCLES && held_at_max > 10 && clears_at_max > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
