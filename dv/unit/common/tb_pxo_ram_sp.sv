// One-port RAM testbench

module tb_pxo_ram_sp;

  // Flops, one macro, and tilings in depth, in width and with a ragged last row
  localparam int unsigned LANES = 7;
  localparam int unsigned DEPTHS[LANES] = '{16, 100, 2048, 512, 3000, 100, 1};
  localparam int unsigned WIDTHS[LANES] = '{8, 40, 32, 36, 40, 300, 8};
  localparam int unsigned CYCLES_PER_PHASE = 6000;

  logic        clk;
  int unsigned access_percent;
  int unsigned window;
  logic        sweep;
  int unsigned reads_checked  [LANES];
  int unsigned errors         [LANES];
  int unsigned total_errors;
  string       test_name;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tb_pxo_ram_lane #(
        .DEPTH(DEPTHS[lane]),
        .WIDTH(WIDTHS[lane])
    ) u_lane (
        .clk           (clk),
        .access_percent(access_percent),
        .window        (window),
        .sweep         (sweep),
        .reads_checked (reads_checked[lane]),
        .errors        (errors[lane])
    );
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic run_phase(input string name, input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    $display("progress: %s done at %0t", name, $time);
    for (int lane = 0; lane < LANES; lane++) begin
      $display("  %0dx%0d: %0d reads checked", DEPTHS[lane], WIDTHS[lane], reads_checked[lane]);
    end
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_pxo_ram_sp";
    access_percent = 0;
    window = 1;
    sweep = 1'b1;

    // Write every word, then mix reads and writes near and far
    run_phase("sweep", 3000);
    sweep = 1'b0;
    access_percent = 80;
    window = 8;
    run_phase("narrow window", CYCLES_PER_PHASE);
    window = 1 << 16;
    run_phase("whole array", CYCLES_PER_PHASE);
    access_percent = 30;
    window = 64;
    run_phase("sparse accesses", CYCLES_PER_PHASE);

    total_errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      if (reads_checked[lane] < 2000) begin
        total_errors++;
        $display("FAIL: lane %0d checked only %0d reads", lane, reads_checked[lane]);
      end
    end
    if (total_errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors", test_name, total_errors);
    end
    $finish;
  end

endmodule
