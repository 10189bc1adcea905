// FIFO testbench

module tb_pxo_fifo;

  localparam int unsigned LANES = 5;
  localparam int unsigned CYCLES_PER_PHASE = 4000;

  logic        clk;
  logic        rst_n;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned pushes       [LANES];
  int unsigned pops         [LANES];
  int unsigned errors       [LANES];
  int unsigned total_errors;
  int unsigned total_pops;
  string       test_name;

  // Flops, uneven depth, single entry, and register file with fetch buffer
  tb_pxo_fifo_lane #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_lane0 (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .pushes      (pushes[0]),
      .pops        (pops[0]),
      .errors      (errors[0])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(5),
      .WIDTH(16)
  ) u_lane1 (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .pushes      (pushes[1]),
      .pops        (pops[1]),
      .errors      (errors[1])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_lane2 (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .pushes      (pushes[2]),
      .pops        (pops[2]),
      .errors      (errors[2])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(200),
      .WIDTH(48),
      .OUT_LATENCY(3)
  ) u_lane3 (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .pushes      (pushes[3]),
      .pops        (pops[3]),
      .errors      (errors[3])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(64),
      .WIDTH(100),
      .OUT_LATENCY(3)
  ) u_lane4 (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_percent(push_percent),
      .pop_percent (pop_percent),
      .pushes      (pushes[4]),
      .pops        (pops[4]),
      .errors      (errors[4])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic run_phase(input string name, input int unsigned push, input int unsigned pop);
    push_percent = push;
    pop_percent  = pop;
    repeat (CYCLES_PER_PHASE) @(posedge clk);
    $display("progress: %s done at %0t", name, $time);
    for (int lane = 0; lane < LANES; lane++) begin
      $display("  lane %0d: %0d pushes, %0d pops", lane, pushes[lane], pops[lane]);
    end
  endtask

  // Reset between edges, in the middle of traffic
  task automatic reset_pulse();
    @(negedge clk);
    #0.5 rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_pxo_fifo";
    rst_n = 1'b0;
    push_percent = 0;
    pop_percent = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Fill, drain, then mix with resets in between
    run_phase("fill", 90, 10);
    run_phase("drain", 10, 90);
    run_phase("balanced", 50, 50);
    reset_pulse();
    run_phase("after reset, full rate", 100, 100);
    run_phase("stalled sink", 100, 30);
    reset_pulse();
    run_phase("after reset, random", 60, 70);

    total_errors = 0;
    total_pops   = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_pops += pops[lane];
      if (pops[lane] < 1000) begin
        total_errors++;
        $display("FAIL: lane %0d popped only %0d entries", lane, pops[lane]);
      end
    end
    if (total_errors == 0) begin
      $display("%0d entries checked", total_pops);
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
