// Buffer ownership testbench

module tb_pxo_reb_own;
  import pxo_pkg::*;

  localparam int unsigned CLOCK_HALF_NS = 5;
  localparam abs_slot_t SLOT = abs_slot_t'(100);
  localparam int unsigned READER_EQ = 1;

  logic           clk;
  logic           rst_n;
  logic           wr_valid;
  reb_pos_t       wr_pos;
  abs_slot_t      wr_slot;
  logic           done_valid;
  fft_reb_done_t  done;
  reb_pos_t       done_pos;
  logic           claim_valid;
  reb_claim_t     claim;
  logic           dmrs_release;
  reb_pos_t       dmrs_release_pos;
  logic           eq_release;
  reb_pos_t       eq_release_pos;
  reb_sym_table_t sym_table;
  logic           overrun;
  abs_slot_t      overrun_slot;

  int unsigned    checks;
  int unsigned    errors;
  int unsigned    overruns;
  abs_slot_t      last_overrun_slot;
  string          test_name;

  pxo_reb_own u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_dp_clear        (1'b0),
      .wr_valid            (wr_valid),
      .wr_pos              (wr_pos),
      .wr_slot             (wr_slot),
      .done_valid          (done_valid),
      .done                (done),
      .done_pos            (done_pos),
      .ctl_reb_claim_valid (claim_valid),
      .ctl_reb_claim       (claim),
      .dmrs_reb_release    (dmrs_release),
      .dmrs_reb_release_pos(dmrs_release_pos),
      .eq_reb_release      (eq_release),
      .eq_reb_release_pos  (eq_release_pos),
      .reb_sym_table       (sym_table),
      .reb_ctl_overrun     (overrun),
      .reb_ctl_overrun_slot(overrun_slot)
  );

  // Drive the clock
  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF_NS) clk = ~clk;
  end

  // Count overrun reports
  always @(posedge clk) begin
    if (rst_n && overrun) begin
      overruns++;
      last_overrun_slot = overrun_slot;
    end
  end

  // Compare one value
  task automatic check(input bit ok, input string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("FAIL: %s at %0t", what, $time);
    end
  endtask

  // Clear every input for the next cycle
  task automatic idle();
    wr_valid     = 1'b0;
    done_valid   = 1'b0;
    claim_valid  = 1'b0;
    dmrs_release = 1'b0;
    eq_release   = 1'b0;
  endtask

  // Apply the inputs of one cycle: a beat, a done record and a claim, each optional
  task automatic cycle(input bit beat, input abs_slot_t beat_slot, input logic [SYM_W-1:0] beat_sym,
                       input bit fin, input abs_slot_t fin_slot, input logic [SYM_W-1:0] fin_sym,
                       input bit take, input abs_slot_t take_slot,
                       input logic [SYM_W-1:0] take_sym);
    wr_valid = beat;
    wr_slot = beat_slot;
    wr_pos = pxo_reb_pos(beat_slot, beat_sym);
    done_valid = fin;
    done = '0;
    done.abs_slot = fin_slot;
    done.sym = fin_sym;
    done_pos = pxo_reb_pos(fin_slot, fin_sym);
    claim_valid = take;
    claim = '0;
    claim.abs_slot = take_slot;
    claim.eq_mask = N_SYM'(1) << take_sym;
    @(negedge clk);
    idle();
  endtask

  // Release one symbol for the equalizer
  task automatic release_eq(input abs_slot_t slot, input logic [SYM_W-1:0] sym);
    eq_release = 1'b1;
    eq_release_pos = pxo_reb_pos(slot, sym);
    @(negedge clk);
    idle();
  endtask

  // Claim a symbol at an offset from its done record and check that it is counted once
  task automatic claim_at_offset(input int offset, input logic [SYM_W-1:0] sym);
    reb_pos_t pos;
    pos = pxo_reb_pos(SLOT, sym);
    for (int step = -4; step <= 4; step++) begin
      cycle(step == -3, SLOT, sym, step == 0, SLOT, sym, step == offset, SLOT, sym);
    end
    repeat (2) @(negedge clk);
    check(sym_table[pos].written && (sym_table[pos].abs_slot == SLOT), $sformatf(
          "symbol %0d reads written with its slot", sym));
    check(u_dut.need_q[READER_EQ][pos] == 1, $sformatf(
          "claim %0d cycles from the done record of symbol %0d counts one need, count %0d",
          offset,
          sym,
          u_dut.need_q[READER_EQ][pos]
          ));
    check(!u_dut.pending_q[0].valid && !u_dut.pending_q[1].valid, $sformatf(
          "no claim pending after the done record, offset %0d", offset));
    release_eq(SLOT, sym);
    @(negedge clk);
    check(u_dut.need_q[READER_EQ][pos] == 0, $sformatf("release of symbol %0d clears its need", sym
          ));
    $display("progress: claim %0d cycles from the done record checked", offset);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reb_own_unit";
    checks = 0;
    errors = 0;
    overruns = 0;
    last_overrun_slot = '0;
    idle();
    wr_pos = '0;
    wr_slot = '0;
    done = '0;
    done_pos = '0;
    claim = '0;
    dmrs_release_pos = '0;
    eq_release_pos = '0;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // Claims before, in and after the cycle of the done record
    for (int offset = -4; offset <= 4; offset++) begin
      claim_at_offset(offset, SYM_W'(offset + 6));
    end
    check(overruns == 0, $sformatf("no overrun while claims meet done records, %0d seen", overruns
          ));

    // A claim in the cycle of a later slot's first beat over its symbol is lost and reported
    cycle(1'b1, SLOT, SYM_W'(1), 1'b0, SLOT, SYM_W'(0), 1'b0, SLOT, SYM_W'(0));
    cycle(1'b0, SLOT, SYM_W'(0), 1'b1, SLOT, SYM_W'(1), 1'b0, SLOT, SYM_W'(0));
    repeat (2) @(negedge clk);
    cycle(1'b1, SLOT + 2, SYM_W'(1), 1'b0, SLOT, SYM_W'(0), 1'b1, SLOT, SYM_W'(1));
    repeat (2) @(negedge clk);
    check(u_dut.need_q[READER_EQ][pxo_reb_pos(SLOT, SYM_W'(1))] == 0,
          "a claim that meets the overwriting beat takes no need");
    check(overruns == 0, "no overrun before the later slot's done record");
    cycle(1'b0, SLOT, SYM_W'(0), 1'b1, SLOT + 2, SYM_W'(1), 1'b0, SLOT, SYM_W'(0));
    repeat (3) @(negedge clk);
    check(overruns == 1, $sformatf("the lost claim is reported once, %0d reports", overruns));
    check(last_overrun_slot == SLOT, $sformatf(
          "the report names slot %0d, got %0d", SLOT, last_overrun_slot));
    check(!u_dut.pending_q[0].valid && !u_dut.pending_q[1].valid,
          "the lost claim leaves nothing pending");
    $display("progress: claim meeting an overwriting beat checked");

    if (errors == 0 && checks > 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s: %0d errors in %0d checks", test_name, errors, checks);
    end
    $finish;
  end

endmodule
