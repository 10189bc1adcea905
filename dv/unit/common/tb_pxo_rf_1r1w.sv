// Register file testbench

module tb_pxo_rf_1r1w;

  // Flops, and macro tilings in depth, in width and with a ragged last row
  localparam int unsigned LANES = 5;
  localparam int unsigned DEPTHS[LANES] = '{16, 64, 300, 32, 100};
  localparam int unsigned WIDTHS[LANES] = '{8, 64, 70, 200, 46};
  localparam int unsigned CYCLES_PER_PHASE = 6000;

  logic        clk;
  logic        rst_n;
  int unsigned access_percent;
  int unsigned window;
  int unsigned reads_checked  [LANES];
  int unsigned same_word_reads[LANES];
  int unsigned errors         [LANES];
  int unsigned total_errors;
  string       test_name;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    tb_pxo_rf_lane #(
        .DEPTH(DEPTHS[lane]),
        .WIDTH(WIDTHS[lane])
    ) u_lane (
        .clk            (clk),
        .rst_n          (rst_n),
        .access_percent (access_percent),
        .window         (window),
        .reads_checked  (reads_checked[lane]),
        .same_word_reads(same_word_reads[lane]),
        .errors         (errors[lane])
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
      $display("  %0dx%0d: %0d reads checked, %0d of the word being written", DEPTHS[lane],
               WIDTHS[lane], reads_checked[lane], same_word_reads[lane]);
    end
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    #0.5 rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_pxo_rf_1r1w";
    access_percent = 70;
    window = 4;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Collide often in a narrow window, then spread out, with resets between
    run_phase("narrow window", CYCLES_PER_PHASE);
    reset_pulse();
    window = 1 << 16;
    access_percent = 90;
    run_phase("whole array", 3 * CYCLES_PER_PHASE);
    reset_pulse();
    window = 2;
    access_percent = 50;
    run_phase("two words", CYCLES_PER_PHASE);

    total_errors = 0;
    for (int lane = 0; lane < LANES; lane++) begin
      total_errors += errors[lane];
      if (reads_checked[lane] < 2000 || same_word_reads[lane] < 100) begin
        total_errors++;
        $display("FAIL: lane %0d checked only %0d reads, %0d of the word being written", lane,
                 reads_checked[lane], same_word_reads[lane]);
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
