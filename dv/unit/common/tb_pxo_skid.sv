// Skid buffer testbench

module tb_pxo_skid;

  localparam int unsigned WIDTH = 16;
  localparam int unsigned CYCLES_PER_PHASE = 5000;

  logic                    clk;
  logic                    rst_n;
  logic                    in_valid;
  logic                    in_ready;
  logic        [WIDTH-1:0] in_data;
  logic                    out_valid;
  logic                    out_ready;
  logic        [WIDTH-1:0] out_data;
  logic        [WIDTH-1:0] reference        [$];
  logic                    ready_after_edge;
  logic                    live;
  int unsigned             push_percent;
  int unsigned             pop_percent;
  int unsigned             pushes;
  int unsigned             pops;
  int unsigned             errors;
  int unsigned             phase_pops;
  string                   test_name;

  pxo_skid #(
      .WIDTH(WIDTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  task automatic report(input string message);
    errors++;
    if (errors <= 10) $display("FAIL: at %0t: %s", $time, message);
  endtask

  // Drive a well-behaved source and a random sink between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(99) < push_percent;
        in_data  <= WIDTH'($urandom);
      end
      out_ready <= $urandom_range(99) < pop_percent;
    end
  end

  // Check that ready does not follow the sink within a cycle
  always @(posedge clk) begin
    #0.25 ready_after_edge = in_ready;
  end

  always @(negedge clk) begin
    #0.25
    if (rst_n && in_ready !== ready_after_edge) begin
      report("in_ready changed between edges");
    end
  end

  // Compare with a reference queue at each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference.delete();
      live = 1'b0;
    end else begin
      if (out_valid != (reference.size() > 0)) begin
        report($sformatf("out_valid %b with %0d words held", out_valid, reference.size()));
      end
      if (in_ready && reference.size() >= 2) report("ready with two words held");
      if (live && !in_ready && reference.size() < 2) report("not ready with room");
      if (out_valid && out_ready) begin
        if (reference.size() == 0) begin
          report("pop with nothing held");
        end else begin
          if (out_data !== reference[0]) begin
            report($sformatf("out_data %h, expected %h", out_data, reference[0]));
          end
          void'(reference.pop_front());
        end
        pops++;
        phase_pops++;
      end
      if (in_valid && in_ready) begin
        reference.push_back(in_data);
        pushes++;
      end
      live = 1'b1;
    end
  end

  task automatic run_phase(input string name, input int unsigned push, input int unsigned pop);
    push_percent = push;
    pop_percent  = pop;
    phase_pops   = 0;
    repeat (CYCLES_PER_PHASE) @(posedge clk);
    $display("progress: %s, %0d pushes and %0d pops so far", name, pushes, pops);
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    #0.5 rst_n = 1'b0;
    repeat ($urandom_range(3, 1)) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "tb_pxo_skid";
    pushes = 0;
    pops = 0;
    errors = 0;
    push_percent = 0;
    pop_percent = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;

    // Full rate must move one word per cycle
    run_phase("full rate", 100, 100);
    if (phase_pops < CYCLES_PER_PHASE - 3) begin
      report($sformatf("only %0d transfers in %0d cycles at full rate", phase_pops, CYCLES_PER_PHASE
             ));
    end
    run_phase("random stalls", 70, 60);
    reset_pulse();
    run_phase("after reset, heavy stalls", 90, 20);
    run_phase("light source", 20, 90);
    reset_pulse();
    run_phase("after reset, random", 50, 50);

    if (errors == 0 && pops > 10000) begin
      $display("%0d words checked", pops);
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors, %0d words", test_name, errors, pops);
    end
    $finish;
  end

endmodule
