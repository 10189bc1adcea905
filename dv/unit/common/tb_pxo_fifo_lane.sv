// FIFO test lane

module tb_pxo_fifo_lane #(
    parameter int unsigned DEPTH = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit FLOPS = 1'b0,
    parameter bit MACROS = 1'b0,
    parameter bit FORWARD = 1'b0,
    parameter int unsigned OUT_LATENCY = 0,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic        clk,
    input  logic        rst_n,
    input  int unsigned push_percent,
    input  int unsigned pop_percent,
    input  int unsigned clear_permille,
    output int unsigned pushes,
    output int unsigned pops,
    output int unsigned clears,
    output int unsigned clears_full,
    output int unsigned clears_busy,
    output int unsigned errors
);

  logic                      clear;
  logic                      in_valid;
  logic                      in_ready;
  logic        [  WIDTH-1:0] in_data;
  logic                      out_valid;
  logic                      out_ready;
  logic        [  WIDTH-1:0] out_data;
  logic                      full;
  logic                      empty;
  logic        [COUNT_W-1:0] count;
  logic        [  WIDTH-1:0] reference [$];
  int unsigned               waiting;

  pxo_fifo #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .FLOPS  (FLOPS),
      .MACROS (MACROS),
      .FORWARD(FORWARD)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .full     (full),
      .empty    (empty),
      .count    (count)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] value;
    value = '0;
    for (int unsigned word = 0; word < (WIDTH + 31) / 32; word++) begin
      value = WIDTH'({value, $urandom});
    end
    return value;
  endfunction

  task automatic report(input string message);
    errors++;
    if (errors <= 10) begin
      $display("FAIL: fifo %0dx%0d at %0t: %s", DEPTH, WIDTH, $time, message);
    end
  endtask

  // Drive a well-behaved source, a random sink and random clears between edges
  always @(negedge clk) begin
    if (!rst_n) begin
      in_valid  <= 1'b0;
      out_ready <= 1'b0;
      clear     <= 1'b0;
    end else begin
      if (!in_valid || in_ready) begin
        in_valid <= $urandom_range(99) < push_percent;
        in_data  <= random_word();
      end
      out_ready <= $urandom_range(99) < pop_percent;
      clear     <= $urandom_range(999) < clear_permille;
    end
  end

  // Compare with a reference queue at each edge
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference.delete();
      waiting = 0;
    end else begin
      if (int'(count) != reference.size()) begin
        report($sformatf("count %0d, reference holds %0d", count, reference.size()));
      end
      if (full != (reference.size() == DEPTH)) report("full flag wrong");
      if (empty != (reference.size() == 0)) report("empty flag wrong");
      if (in_ready && full) report("ready while full");
      if (out_valid && reference.size() == 0) report("valid while empty");
      if (reference.size() > 0 && !out_valid) begin
        waiting++;
        if (waiting > OUT_LATENCY) report("entry held back from the output");
      end else begin
        waiting = 0;
      end
      if (out_valid && out_ready && reference.size() > 0) begin
        if (out_data !== reference[0]) begin
          report($sformatf("out_data %h, expected %h", out_data, reference[0]));
        end
        void'(reference.pop_front());
        pops++;
      end
      // Empty the reference on a clear, after the pop of its cycle, and
      // drop the push of that cycle
      if (clear) begin
        clears++;
        if (reference.size() == DEPTH) clears_full++;
        if (in_valid && in_ready && out_valid && out_ready) clears_busy++;
        reference.delete();
      end else if (in_valid && in_ready) begin
        reference.push_back(in_data);
        pushes++;
      end
    end
  end

  initial begin
    pushes      = 0;
    pops        = 0;
    clears      = 0;
    clears_full = 0;
    clears_busy = 0;
    errors      = 0;
  end

endmodule
