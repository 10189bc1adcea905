// Reset synchronizer testbench

module tb_pxo_rst_sync;

  localparam int unsigned CLOCK_HALF_NS = 5;
  localparam int unsigned PULSES = 400;

  logic clk;
  logic rst_n;
  logic rst_sync2_n;
  logic rst_sync3_n;
  int unsigned edges_since_release;
  int unsigned checks;
  int unsigned errors;
  string test_name;

  pxo_rst_sync #(
      .STAGES(2)
  ) u_dut2 (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync2_n)
  );

  pxo_rst_sync #(
      .STAGES(3)
  ) u_dut3 (
      .clk(clk),
      .rst_n(rst_n),
      .rst_sync_n(rst_sync3_n)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // Count edges since the reset input was released
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      edges_since_release <= 0;
    end else begin
      edges_since_release <= edges_since_release + 1;
    end
  end

  // Compare both instances with the edge count just before each clock edge
  always @(negedge clk) begin
    if ($time > 0) checks++;
    if ($time > 0 && rst_sync2_n !== (rst_n && edges_since_release >= 2)) begin
      errors++;
      $display("FAIL: STAGES=2 output %b after %0d edges, input %b at %0t", rst_sync2_n,
               edges_since_release, rst_n, $time);
    end
    if ($time > 0 && rst_sync3_n !== (rst_n && edges_since_release >= 3)) begin
      errors++;
      $display("FAIL: STAGES=3 output %b after %0d edges, input %b at %0t", rst_sync3_n,
               edges_since_release, rst_n, $time);
    end
  end

  // Pick a time between clock edges, away from the checking edge
  function automatic int unsigned between_edges();
    return $urandom_range(CLOCK_HALF_NS - 1, 1) + ($urandom_range(1, 0) == 1 ? CLOCK_HALF_NS : 0);
  endfunction

  // Check that assertion reaches the outputs without a clock
  task automatic assert_reset(input int unsigned offset_ns);
    #(offset_ns);
    rst_n = 1'b0;
    #1;
    checks++;
    if (rst_sync2_n !== 1'b0 || rst_sync3_n !== 1'b0) begin
      errors++;
      $display("FAIL: outputs %b %b one step after assertion at %0t", rst_sync2_n, rst_sync3_n,
               $time);
    end
  endtask

  // Pulse the reset at random phases and lengths
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "pxo_rst_sync";
    checks = 0;
    errors = 0;
    rst_n  = 1'b0;
    #(7 * CLOCK_HALF_NS);
    for (int unsigned pulse = 0; pulse < PULSES; pulse++) begin
      rst_n = 1'b1;
      repeat ($urandom_range(8, 0)) @(posedge clk);
      assert_reset(between_edges());
      repeat ($urandom_range(3, 0)) @(posedge clk);
      #(between_edges());
      if (pulse % 100 == 99) $display("progress: %0d reset pulses, %0d checks", pulse + 1, checks);
    end
    rst_n = 1'b1;
    repeat (5) @(posedge clk);
    @(negedge clk);
    if (errors == 0 && checks > 1000) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
