// FIFO testbench

module tb_pxo_fifo;

  localparam int unsigned LANES = 8;
  localparam int unsigned CLEARS_MIN = 50;
  localparam int unsigned SINGLE_LANE = 2;
  localparam int unsigned CYCLES_PER_PHASE = 4000;

  logic        clk;
  logic        rst_n;
  int unsigned push_percent;
  int unsigned pop_percent;
  int unsigned clear_permille;
  int unsigned pushes         [LANES];
  int unsigned pops           [LANES];
  int unsigned clears         [LANES];
  int unsigned clears_full    [LANES];
  int unsigned clears_busy    [LANES];
  int unsigned errors         [LANES];
  int unsigned total_errors;
  int unsigned total_pops;
  string       test_name;

  // Flops, uneven depth, single entry, register file with fetch buffer, flops
  // kept above the macro size, and forwarding register files, one of them
  // forced below the macro size
  tb_pxo_fifo_lane #(
      .DEPTH(4),
      .WIDTH(8)
  ) u_lane0 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[0]),
      .pops          (pops[0]),
      .clears        (clears[0]),
      .clears_full   (clears_full[0]),
      .clears_busy   (clears_busy[0]),
      .errors        (errors[0])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(5),
      .WIDTH(16)
  ) u_lane1 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[1]),
      .pops          (pops[1]),
      .clears        (clears[1]),
      .clears_full   (clears_full[1]),
      .clears_busy   (clears_busy[1]),
      .errors        (errors[1])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(1),
      .WIDTH(8)
  ) u_lane2 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[2]),
      .pops          (pops[2]),
      .clears        (clears[2]),
      .clears_full   (clears_full[2]),
      .clears_busy   (clears_busy[2]),
      .errors        (errors[2])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(200),
      .WIDTH(48),
      .OUT_LATENCY(3)
  ) u_lane3 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[3]),
      .pops          (pops[3]),
      .clears        (clears[3]),
      .clears_full   (clears_full[3]),
      .clears_busy   (clears_busy[3]),
      .errors        (errors[3])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(64),
      .WIDTH(100),
      .OUT_LATENCY(3)
  ) u_lane4 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[4]),
      .pops          (pops[4]),
      .clears        (clears[4]),
      .clears_full   (clears_full[4]),
      .clears_busy   (clears_busy[4]),
      .errors        (errors[4])
  );

  tb_pxo_fifo_lane #(
      .DEPTH(9),
      .WIDTH(581),
      .FLOPS(1'b1)
  ) u_lane5 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[5]),
      .pops          (pops[5]),
      .clears        (clears[5]),
      .clears_full   (clears_full[5]),
      .clears_busy   (clears_busy[5]),
      .errors        (errors[5])
  );

  tb_pxo_fifo_lane #(
      .DEPTH  (16),
      .WIDTH  (40),
      .MACROS (1'b1),
      .FORWARD(1'b1)
  ) u_lane6 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[6]),
      .pops          (pops[6]),
      .clears        (clears[6]),
      .clears_full   (clears_full[6]),
      .clears_busy   (clears_busy[6]),
      .errors        (errors[6])
  );

  tb_pxo_fifo_lane #(
      .DEPTH  (200),
      .WIDTH  (48),
      .FORWARD(1'b1)
  ) u_lane7 (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_percent  (push_percent),
      .pop_percent   (pop_percent),
      .clear_permille(clear_permille),
      .pushes        (pushes[7]),
      .pops          (pops[7]),
      .clears        (clears[7]),
      .clears_full   (clears_full[7]),
      .clears_busy   (clears_busy[7]),
      .errors        (errors[7])
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic run_phase(input string name, input int unsigned push, input int unsigned pop,
                           input int unsigned clear);
    push_percent   = push;
    pop_percent    = pop;
    clear_permille = clear;
    repeat (CYCLES_PER_PHASE) @(posedge clk);
    $display("progress: %s done at %0t", name, $time);
    for (int lane = 0; lane < LANES; lane++) begin
      $display("  lane %0d: %0d pushes, %0d pops, %0d clears (%0d full, %0d with push and pop)",
               lane, pushes[lane], pops[lane], clears[lane], clears_full[lane], clears_busy[lane]);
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
    clear_permille = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Fill, drain, then mix with resets and clears in between
    run_phase("fill", 90, 10, 0);
    run_phase("drain", 10, 90, 0);
    run_phase("balanced with clears", 50, 50, 5);
    reset_pulse();
    run_phase("after reset, full rate", 100, 100, 0);
    run_phase("stalled sink with clears", 100, 30, 20);
    run_phase("clears when full", 100, 10, 2);
    run_phase("frequent clears", 80, 60, 100);
    reset_pulse();
    run_phase("after reset, random", 60, 70, 10);

    total_errors = 0;
    total_pops   = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      total_pops += pops[lane];
      if (pops[lane] < 1000) begin
        total_errors++;
        $display("FAIL: lane %0d popped only %0d entries", lane, pops[lane]);
      end
      // A single entry cannot take a push and a pop in one cycle
      if (clears[lane] < CLEARS_MIN || clears_full[lane] == 0 ||
          (clears_busy[lane] == 0 && lane != SINGLE_LANE)) begin
        total_errors++;
        $display("FAIL: lane %0d saw %0d clears, %0d when full, %0d with push and pop", lane,
                 clears[lane], clears_full[lane], clears_busy[lane]);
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
