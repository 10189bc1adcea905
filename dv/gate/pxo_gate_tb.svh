// Reset sequence and checks of a gate-level testbench

  // Package constants, set by the make fragment from pxo_pkg
  parameter INFLIGHT_DEPTH = 0;
  parameter N_WIN = 0;
  parameter N_SYM = 0;
  parameter N_REB_OVERRUN = 0;
  localparam N_REB_POS = 2 * N_SYM;

  // Schedule in cycles. A control output must be known from RESET_KNOWN_CYCLES after rst_n
  // falls until the end of the window, except for the first SETTLE_CYCLES - 1 cycles after
  // the release.
  localparam real CLOCK_PERIOD = 2.713;
  localparam POWER_UP_CYCLES = 3;
  localparam RESET_CYCLES = 16;
  localparam RESET_KNOWN_CYCLES = 2;
  localparam SETTLE_CYCLES = 1;
  localparam WINDOW_CYCLES = 256;
  localparam MAX_REPORTS = 20;
  localparam NOTE_MAX_W = 8192;

  reg clk;
  reg rst_n;
  integer cycle;
  integer errors;
  integer checks;
  integer check_cycles;
  integer unknown;
  integer bit_index;
  integer idle_entry;
  reg [NOTE_MAX_W-1:0] note_value;

  // Check one control output in the current cycle
  `define PXO_GATE_CHECK(NAME, VALUE) \
    checks = checks + 1; \
    if ($isunknown(VALUE)) begin \
      errors = errors + 1; \
      if (errors <= MAX_REPORTS) begin \
        $display("FAIL %0s: %0s is %b in cycle %0d", TEST, NAME, VALUE, cycle); \
      end \
    end

  // Check a sideband output in the cycles where its valid is high, as the bus rules ask
  `define PXO_GATE_CHECK_WITH(NAME, VALID, VALUE) \
    if (VALID !== 1'b0) begin \
      `PXO_GATE_CHECK(NAME, VALUE) \
    end

  // Idle a struct port of COUNT entries: every bit unknown except the FIELD_W valid or
  // handshake bits at the top of each entry, which are low
  `define PXO_GATE_IDLE_ENTRIES(VECTOR, COUNT, ENTRY_W, FIELD_W) \
    VECTOR = {$bits(VECTOR){1'bx}}; \
    for (idle_entry = 0; idle_entry < (COUNT); idle_entry = idle_entry + 1) begin \
      VECTOR[idle_entry*(ENTRY_W)+(ENTRY_W)-1-:(FIELD_W)] = {(FIELD_W){1'b0}}; \
    end

  // Report the unknown bits of an output that carries data
  `define PXO_GATE_NOTE(NAME, VALUE) \
    note_value = VALUE; \
    unknown = 0; \
    for (bit_index = 0; bit_index < $bits(VALUE); bit_index = bit_index + 1) begin \
      if ($isunknown(note_value[bit_index])) unknown = unknown + 1; \
    end \
    $display("%0s: data output %0s has %0d of %0d bits unknown", TEST, NAME, unknown, \
             $bits(VALUE));

  // Run the clock from time zero
  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2.0) clk = ~clk;
  end

  // Check the package constants
  initial begin
    errors = 0;
    checks = 0;
    check_cycles = 0;
    cycle = -(POWER_UP_CYCLES + RESET_CYCLES);
    rst_n = 1'bx;
    if (INFLIGHT_DEPTH == 0 || N_WIN == 0 || N_SYM == 0 || N_REB_OVERRUN == 0) begin
      $display("FAIL %0s: package constants not set", TEST);
      $fatal(1, "FAIL %0s", TEST);
    end
    $display("%0s: rst_n unknown for %0d cycles, then low for %0d cycles", TEST,
             POWER_UP_CYCLES, RESET_CYCLES);
  end

  // Count cycles from the release, check in the middle of every cycle, then drive rst_n.
  // Cycle 0 is the last cycle in reset.
  always @(negedge clk) begin
    cycle = cycle + 1;
    if (cycle >= RESET_KNOWN_CYCLES - RESET_CYCLES && (cycle <= 0 || cycle >= SETTLE_CYCLES)) begin
      check_controls();
      check_cycles = check_cycles + 1;
    end
    if (cycle == -RESET_CYCLES) begin
      rst_n = 1'b0;
    end
    if (cycle == 0) begin
      rst_n = 1'b1;
      $display("%0s: rst_n released, checking for %0d cycles", TEST, WINDOW_CYCLES);
    end
    if (cycle == WINDOW_CYCLES) begin
      finish_run();
    end
  end

  // Summarize and stop
  task finish_run;
    begin
      note_data();
      if (checks == 0) begin
        $display("FAIL %0s: no check ran", TEST);
        $fatal(1, "FAIL %0s", TEST);
      end else if (errors > 0) begin
        $display("FAIL %0s: %0d unknown control values in %0d checks over %0d cycles", TEST,
                 errors, checks, check_cycles);
        $fatal(1, "FAIL %0s", TEST);
      end else begin
        $display("%0s: %0d control checks over %0d cycles, all known", TEST, checks,
                 check_cycles);
        $display("PASS %0s", TEST);
        $finish;
      end
    end
  endtask
