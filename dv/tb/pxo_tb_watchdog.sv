// Progress watchdog

module pxo_tb_watchdog (
    input logic clk,
    input logic progress
);

  longint bound;
  longint idle;
  longint limit;
  longint cycle;
  string  waiting_for;

  initial begin
    bound = 0;
    idle = 0;
    limit = 0;
    cycle = 0;
    waiting_for = "";
  end

  // Fail when the bound passes without progress, or the whole test passes its limit
  always @(posedge clk) begin
    cycle = cycle + 1;
    if (progress) begin
      idle = 0;
    end else begin
      idle = idle + 1;
    end
    if (bound != 0 && idle > bound) begin
      $fatal(1, "FAIL watchdog: no progress for %0d cycles while waiting for %s", bound,
             waiting_for);
    end
    if (limit != 0 && cycle > limit) begin
      $fatal(1, "FAIL watchdog: test ran past its limit of %0d cycles", limit);
    end
  end

  // Arm with a bound of idle cycles and what the test is waiting for
  task automatic arm(input longint cycles, input string what);
    bound = cycles;
    idle = 0;
    waiting_for = what;
  endtask

  task automatic disarm();
    bound = 0;
  endtask

  task automatic kick();
    idle = 0;
  endtask

  task automatic set_limit(input longint cycles);
    limit = cycles;
  endtask

endmodule
