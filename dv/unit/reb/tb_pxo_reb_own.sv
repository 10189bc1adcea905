// Buffer ownership testbench

module tb_pxo_reb_own;
  import pxo_pkg::*;

  localparam abs_slot_t SLOT = abs_slot_t'(100);
  localparam int unsigned READER_EQ = 1;

  int unsigned overruns;
  abs_slot_t   last_overrun_slot;
  string       test_name;

  tb_pxo_reb_own_bench bench ();

  // Count overrun reports
  always @(posedge bench.clk) begin
    for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
      if (bench.rst_n && bench.overrun[lane].valid) begin
        overruns++;
        last_overrun_slot = bench.overrun[lane].abs_slot;
      end
    end
  end

  // Apply the inputs of one cycle: a beat, a done record and a claim, each optional
  task automatic cycle(input bit beat, input abs_slot_t beat_slot, input logic [SYM_W-1:0] beat_sym,
                       input bit fin, input abs_slot_t fin_slot, input logic [SYM_W-1:0] fin_sym,
                       input bit take, input abs_slot_t take_slot,
                       input logic [SYM_W-1:0] take_sym);
    bench.drive(beat, beat_slot, pxo_reb_pos(beat_slot, beat_sym), fin, fin_slot, fin_sym,
                pxo_reb_pos(fin_slot, fin_sym), take, take_slot, take_sym);
    @(negedge bench.clk);
    bench.idle();
  endtask

  // Release one symbol for the equalizer
  task automatic release_eq(input abs_slot_t slot, input logic [SYM_W-1:0] sym);
    bench.pulse_eq_release(pxo_reb_pos(slot, sym));
  endtask

  // Claim a symbol at an offset from its done record and check that it is counted once
  task automatic claim_at_offset(input int offset, input logic [SYM_W-1:0] sym);
    reb_pos_t pos;
    pos = pxo_reb_pos(SLOT, sym);
    for (int step = -4; step <= 4; step++) begin
      cycle(step == -3, SLOT, sym, step == 0, SLOT, sym, step == offset, SLOT, sym);
    end
    repeat (2) @(negedge bench.clk);
    bench.check(bench.sym_table[pos].written && (bench.sym_table[pos].abs_slot == SLOT), $sformatf(
                "symbol %0d reads written with its slot", sym));
    bench.check(bench.u_dut.need_q[READER_EQ][pos] == 1, $sformatf(
                "claim %0d cycles from the done record of symbol %0d sets the need of entry 0, %b",
                offset,
                sym,
                bench.u_dut.need_q[READER_EQ][pos]
                ));
    bench.check(!bench.u_dut.pending_q[0].valid && !bench.u_dut.pending_q[1].valid, $sformatf(
                "no claim pending after the done record, offset %0d", offset));
    release_eq(SLOT, sym);
    @(negedge bench.clk);
    bench.check(bench.u_dut.need_q[READER_EQ][pos] == 0, $sformatf(
                "release of symbol %0d clears its need", sym));
    $display("progress: claim %0d cycles from the done record checked", offset);
  endtask

  // Write one whole symbol: a beat, then its done record
  task automatic write_symbol(input abs_slot_t slot, input logic [SYM_W-1:0] sym);
    cycle(1'b1, slot, sym, 1'b0, slot, sym, 1'b0, slot, sym);
    cycle(1'b0, slot, sym, 1'b1, slot, sym, 1'b0, slot, sym);
  endtask

  // Flush at the search's alignment, with old tags equal to and after the first aligned slot
  task automatic flush_case();
    abs_slot_t first;
    int unsigned overruns_before;
    reb_pos_t pos_x3;
    reb_pos_t pos_x9;
    reb_pos_t pos_y4;
    reb_pos_t pos_y7;

    first = abs_slot_t'(300);
    pos_x3 = pxo_reb_pos(first, SYM_W'(3));
    pos_x9 = pxo_reb_pos(first, SYM_W'(9));
    pos_y4 = pxo_reb_pos(first + 1, SYM_W'(4));
    pos_y7 = pxo_reb_pos(first + 1, SYM_W'(7));
    overruns_before = overruns;

    // Old numbering: a symbol tagged with the first aligned slot, one tagged after the slot
    // after it, and a symbol still being written at the flush
    write_symbol(first, SYM_W'(3));
    write_symbol(first + 3, SYM_W'(4));
    cycle(1'b1, first, SYM_W'(9), 1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    @(negedge bench.clk);
    bench.check(
        bench.sym_table[pos_x3].written && (bench.sym_table[pos_x3].abs_slot == first),
        "before the flush the old symbol reads written with the first aligned slot's number");

    // Flush, then claim symbols 3 and 9 of the first aligned slot and 4 of the next
    bench.pulse_flush();
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      bench.check(!bench.sym_table[pos].written, $sformatf(
                  "position %0d reads not written after the flush", pos));
    end
    bench.check(bench.sym_table[pos_x3].abs_slot == first,
                "the flush keeps the slot numbers of the table");
    cycle(1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0), 1'b1, first, SYM_W'(3));
    cycle(1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0), 1'b1, first, SYM_W'(9));
    cycle(1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0), 1'b1, first + 1, SYM_W'(4));
    @(negedge bench.clk);
    bench.check(bench.u_dut.need_q == '0, "claims after the flush take no need from old symbols");
    bench.check(bench.u_dut.pending_q[0].valid && bench.u_dut.pending_q[1].valid,
                "claims of both aligned slots wait");
    $display("progress: flush over old symbols with the first aligned slot's number checked");

    // Old beats and done records that trail the flush are ignored
    cycle(1'b1, first, SYM_W'(9), 1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    cycle(1'b1, first + 2, SYM_W'(10), 1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first, SYM_W'(9), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first + 2, SYM_W'(3), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first + 3, SYM_W'(4), 1'b0, first, SYM_W'(0));
    @(negedge bench.clk);
    bench.check(!bench.sym_table[pos_x9].written,
                "an old done record after the flush writes nothing");
    bench.check(bench.sym_table[pxo_reb_pos(first, SYM_W'(10))].abs_slot == SLOT,
                "an old beat after the flush leaves the slot number of its position");
    bench.check(
        bench.u_dut.pending_q[0].valid && bench.u_dut.pending_q[1].valid &&
          (bench.u_dut.pending_q[0].need != '0) && (bench.u_dut.pending_q[1].need != '0),
        "old done records of later slots drop no claim");
    bench.check(overruns == overruns_before, "old writes after the flush report no bench.overrun");

    // The first aligned slot's symbol 0 ends the beat hold, and an old done record that
    // trails its first beat is still ignored
    cycle(1'b1, first, SYM_W'(0), 1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first + 2, SYM_W'(9), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    @(negedge bench.clk);
    bench.check(bench.sym_table[pxo_reb_pos(first, SYM_W'(0)
                )].written && (bench.sym_table[pxo_reb_pos(first, SYM_W'(0))].abs_slot == first),
                "symbol 0 of the first aligned slot reads written");
    bench.check(!bench.sym_table[pos_x9].written, "the trailing old done record writes nothing");
    bench.check(overruns == overruns_before,
                "no bench.overrun up to symbol 0 of the first aligned slot");

    // The claimed symbols complete as the aligned slots are written in order
    for (int sym = 1; sym < N_SYM; sym++) begin
      write_symbol(first, SYM_W'(sym));
    end
    for (int sym = 0; sym <= 4; sym++) begin
      write_symbol(first + 1, SYM_W'(sym));
    end
    @(negedge bench.clk);
    bench.check(bench.u_dut.need_q[READER_EQ][pos_x3] == 1,
                "symbol 3 of the first aligned slot is needed by entry 0");
    bench.check(bench.u_dut.need_q[READER_EQ][pos_x9] == 1,
                "symbol 9 of the first aligned slot is needed by entry 0");
    bench.check(bench.u_dut.need_q[READER_EQ][pos_y4] == 1,
                "symbol 4 of the next slot is needed by entry 0");
    bench.check(!bench.u_dut.pending_q[0].valid && !bench.u_dut.pending_q[1].valid,
                "no claim waits any more");
    bench.check(overruns == overruns_before,
                "the aligned claims complete without an bench.overrun");
    release_eq(first, SYM_W'(3));
    release_eq(first, SYM_W'(9));
    release_eq(first + 1, SYM_W'(4));
    @(negedge bench.clk);
    bench.check(bench.u_dut.need_q == '0, "the releases clear the needs");
    $display("progress: claims of the aligned slots after the flush checked");

    // After symbol 0 the usual rule is back: a later slot's done record drops a waiting claim
    cycle(1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0), 1'b1, first + 1, SYM_W'(7));
    cycle(1'b1, first + 3, SYM_W'(7), 1'b0, first, SYM_W'(0), 1'b0, first, SYM_W'(0));
    cycle(1'b0, first, SYM_W'(0), 1'b1, first + 3, SYM_W'(7), 1'b0, first, SYM_W'(0));
    repeat (3) @(negedge bench.clk);
    bench.check(overruns == overruns_before + 1, $sformatf(
                "a later slot's done record after the hold drops the claim, %0d reports",
                overruns - overruns_before
                ));
    bench.check(last_overrun_slot == first + 1, "the dropped claim names its slot");
    bench.check(bench.sym_table[pos_y7].written && (bench.sym_table[pos_y7].abs_slot == first + 3),
                "the later slot's symbol reads written");
    release_eq(first + 1, SYM_W'(7));
    $display("progress: the usual rule after the hold checked");
  endtask

  // A clear ends the holds of a flush, so the next beat is taken whatever its symbol
  task automatic clear_case();
    abs_slot_t next;
    reb_pos_t  pos;
    next = SLOT + 6;
    pos  = pxo_reb_pos(next, SYM_W'(5));
    bench.pulse_flush();
    bench.pulse_clear();
    bench.check(bench.sym_table == '0, "the clear empties the table");
    cycle(1'b1, next, SYM_W'(5), 1'b0, next, SYM_W'(5), 1'b0, next, SYM_W'(5));
    bench.check(!bench.sym_table[pos].written && (bench.sym_table[pos].abs_slot == next), $sformatf(
                "a beat of symbol 5 after the clear sets its slot %0d, got %0d",
                next,
                bench.sym_table[pos].abs_slot
                ));
    cycle(1'b0, next, SYM_W'(5), 1'b1, next, SYM_W'(5), 1'b0, next, SYM_W'(5));
    bench.check(bench.sym_table[pos].written && (bench.sym_table[pos].abs_slot == next),
                "its done record marks it written");
    $display("progress: beats and done records after a clear that follows a flush checked");
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reb_own_unit";
    overruns = 0;
    last_overrun_slot = '0;
    bench.start();

    // Claims before, in and after the cycle of the done record
    for (int offset = -4; offset <= 4; offset++) begin
      claim_at_offset(offset, SYM_W'(offset + 6));
    end
    bench.check(overruns == 0, $sformatf(
                "no bench.overrun while claims meet done records, %0d seen", overruns));

    // A claim in the cycle of a later slot's first beat over its symbol is lost and reported
    cycle(1'b1, SLOT, SYM_W'(1), 1'b0, SLOT, SYM_W'(0), 1'b0, SLOT, SYM_W'(0));
    cycle(1'b0, SLOT, SYM_W'(0), 1'b1, SLOT, SYM_W'(1), 1'b0, SLOT, SYM_W'(0));
    repeat (2) @(negedge bench.clk);
    cycle(1'b1, SLOT + 2, SYM_W'(1), 1'b0, SLOT, SYM_W'(0), 1'b1, SLOT, SYM_W'(1));
    repeat (2) @(negedge bench.clk);
    bench.check(bench.u_dut.need_q[READER_EQ][pxo_reb_pos(SLOT, SYM_W'(1))] == 0,
                "a claim that meets the overwriting beat takes no need");
    bench.check(overruns == 0, "no bench.overrun before the later slot's done record");
    cycle(1'b0, SLOT, SYM_W'(0), 1'b1, SLOT + 2, SYM_W'(1), 1'b0, SLOT, SYM_W'(0));
    repeat (3) @(negedge bench.clk);
    bench.check(overruns == 1, $sformatf("the lost claim is reported once, %0d reports", overruns));
    bench.check(last_overrun_slot == SLOT, $sformatf(
                "the report names slot %0d, got %0d", SLOT, last_overrun_slot));
    bench.check(!bench.u_dut.pending_q[0].valid && !bench.u_dut.pending_q[1].valid,
                "the lost claim leaves nothing pending");
    $display("progress: claim meeting an overwriting beat checked");

    // The victim's reader gives its release back, so nothing is owed before the flush
    bench.check(bench.u_dut.stale_q[READER_EQ][pxo_reb_pos(SLOT, SYM_W'(1))] == 1,
                "the lost claim's entry waits for its release");
    release_eq(SLOT, SYM_W'(1));
    @(negedge bench.clk);
    bench.check(bench.u_dut.stale_q == '0, "the victim's release clears its stale need");

    flush_case();
    clear_case();

    bench.finish(test_name);
  end

endmodule
