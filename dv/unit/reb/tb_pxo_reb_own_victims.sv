// Buffer ownership victims testbench

module tb_pxo_reb_own_victims;
  import pxo_pkg::*;

  localparam int unsigned REPORT_WAIT = 4;

  int unsigned cycle_count;
  string       test_name;

  tb_pxo_reb_own_bench bench ();

  // Reference state of the buffer, kept by the rules of the unit page: the in-flight entries
  // that need each position, and those of each pending slot and symbol
  abs_slot_t      model_slot   [ N_REB_POS];
  bit             model_written[ N_REB_POS];
  inflight_mask_t model_need   [ N_REB_POS];
  inflight_mask_t model_pending[abs_slot_t] [N_SYM];

  // Expected and reported victims, each with the cycle of its report and its entries
  typedef struct {
    int unsigned    cycle;
    abs_slot_t      slot;
    inflight_mask_t entries;
  } victim_t;

  victim_t expected[$];
  victim_t reported[$];

  // Collect the overrun reports with the number of the edge that samples them
  always @(posedge bench.clk) begin
    for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
      if (bench.rst_n && bench.overrun[lane].valid) begin
        reported.push_back('{cycle: cycle_count, slot: bench.overrun[lane].abs_slot,
                           entries: bench.overrun[lane].victims});
      end
    end
    cycle_count++;
  end

  // Tell whether slot a is later than slot b by the half-range rule
  function automatic bit later(input abs_slot_t a, input abs_slot_t b);
    int unsigned diff;
    diff = (int'(a) - int'(b) + ABS_SLOT_MOD) % ABS_SLOT_MOD;
    return (diff >= 1) && (diff < ABS_SLOT_MOD / 2);
  endfunction

  // Slot n after a slot, across the wrap
  function automatic abs_slot_t slot_plus(input abs_slot_t slot, input int unsigned n);
    return abs_slot_t'((int'(slot) + n) % ABS_SLOT_MOD);
  endfunction

  // Ring position of a symbol
  function automatic reb_pos_t ring_pos(input abs_slot_t slot, input int unsigned sym);
    return REB_POS_W'((int'(slot) % 2) * N_SYM + sym);
  endfunction

  // Apply one cycle: an optional beat, done record and single-symbol claim of an in-flight
  // entry, and predict its victims from the reference state
  task automatic cycle(input bit beat, input abs_slot_t beat_slot, input int unsigned beat_sym,
                       input bit fin, input abs_slot_t fin_slot, input int unsigned fin_sym,
                       input bit take, input abs_slot_t take_slot, input int unsigned take_sym,
                       input inflight_idx_t take_idx = '0);
    reb_pos_t  pos;
    abs_slot_t waiting[$];

    bench.drive(beat, beat_slot, ring_pos(beat_slot, beat_sym), fin, fin_slot, SYM_W'(fin_sym),
                ring_pos(fin_slot, fin_sym), take, take_slot, SYM_W'(take_sym), take_idx);

    // Overwrite a needed symbol of another slot
    if (beat) begin
      pos = ring_pos(beat_slot, beat_sym);
      if ((model_slot[pos] != beat_slot) && (model_need[pos] != 0)) begin
        expected.push_back('{cycle: cycle_count + 1, slot: model_slot[pos],
                           entries: model_need[pos]});
        model_need[pos] = 0;
      end
      model_slot[pos] = beat_slot;
      model_written[pos] = 1'b0;
    end

    // Finish a symbol, moving its own claims to needs and dropping older claims
    if (fin) begin
      pos = ring_pos(fin_slot, fin_sym);
      model_slot[pos] = fin_slot;
      model_written[pos] = 1'b1;
      foreach (model_pending[slot]) begin
        if (model_pending[slot][fin_sym] != 0) begin
          if (slot == fin_slot) begin
            model_need[pos] |= model_pending[slot][fin_sym];
            model_pending[slot][fin_sym] = 0;
          end else if (later(fin_slot, slot)) begin
            expected.push_back('{cycle: cycle_count + 1, slot: slot,
                               entries: model_pending[slot][fin_sym]});
            model_pending[slot][fin_sym] = 0;
          end
        end
      end
    end

    // Claim against the state after this cycle's beat and done record
    if (take) begin
      pos = ring_pos(take_slot, take_sym);
      if (model_written[pos] && (model_slot[pos] == take_slot)) begin
        model_need[pos][take_idx] = 1'b1;
      end else begin
        if (!model_pending.exists(take_slot)) begin
          for (int unsigned sym = 0; sym < N_SYM; sym++) model_pending[take_slot][sym] = '0;
        end
        model_pending[take_slot][take_sym][take_idx] = 1'b1;
      end
    end
    foreach (model_pending[slot]) begin
      if (model_pending[slot].or() == '0) waiting.push_back(slot);
    end
    foreach (waiting[idx]) model_pending.delete(waiting[idx]);

    @(negedge bench.clk);
    bench.idle();
  endtask

  // Write one symbol with a beat and its done record
  task automatic write_symbol(input abs_slot_t slot, input int unsigned sym);
    cycle(1'b1, slot, sym, 1'b0, slot, sym, 1'b0, slot, sym);
    cycle(1'b0, slot, sym, 1'b1, slot, sym, 1'b0, slot, sym);
  endtask

  // Claim one symbol for an in-flight entry in a cycle of its own
  task automatic claim_symbol(input abs_slot_t slot, input int unsigned sym,
                              input inflight_idx_t idx);
    cycle(1'b0, slot, sym, 1'b0, slot, sym, 1'b1, slot, sym, idx);
  endtask

  // Compare the reports with the expected victims, as sets per cycle
  task automatic compare(input string step);
    repeat (REPORT_WAIT) @(negedge bench.clk);
    bench.check(reported.size() == expected.size(), $sformatf(
                "%s: %0d victims expected, %0d reported", step, expected.size(), reported.size()));
    foreach (expected[idx]) begin
      int found[$];
      found = reported.find_first_index(item)
          with (item.cycle == expected[idx].cycle && item.slot == expected[idx].slot &&
                item.entries == expected[idx].entries);
      bench.check(found.size() == 1, $sformatf(
                  "%s: victim slot %0d entries %b of report cycle %0d %s",
                  step,
                  expected[idx].slot,
                  expected[idx].entries,
                  expected[idx].cycle,
                  (found.size() == 1) ? "reported" : "not reported in its cycle"
                  ));
      if (found.size() == 1) reported.delete(found[0]);
    end
    foreach (reported[idx]) begin
      bench.check(1'b0, $sformatf(
                  "%s: report of slot %0d entries %b in cycle %0d has no victim",
                  step,
                  reported[idx].slot,
                  reported[idx].entries,
                  reported[idx].cycle
                  ));
    end
    expected.delete();
    reported.delete();
  endtask

  // A beat victim and two dropped claims in one cycle, and again in the next cycle
  task automatic three_victims_twice(input abs_slot_t base);
    abs_slot_t owner;
    abs_slot_t first_claim;
    abs_slot_t second_claim;
    abs_slot_t later_slot;

    owner = base;
    first_claim = slot_plus(base, 1);
    second_claim = slot_plus(base, 2);
    later_slot = slot_plus(base, 3);

    // Written symbols 5 and 6 of the owner, claimed by two of its entries, of which the first
    // has already released symbol 5
    write_symbol(owner, 5);
    write_symbol(owner, 6);
    claim_symbol(owner, 5, 1);
    claim_symbol(owner, 6, 1);
    claim_symbol(owner, 5, 2);
    claim_symbol(owner, 6, 2);
    bench.pulse_eq_release(ring_pos(owner, 5), INFLIGHT_W'(1));
    model_need[ring_pos(owner, 5)][1] = 1'b0;

    // Two pending claims that wait for symbols 8 and 9
    claim_symbol(first_claim, 8, 3);
    claim_symbol(first_claim, 9, 3);
    claim_symbol(second_claim, 8, 4);
    claim_symbol(second_claim, 9, 4);

    // First beats of a later slot's symbols 8 and 9
    cycle(1'b1, later_slot, 8, 1'b0, later_slot, 8, 1'b0, later_slot, 8);
    cycle(1'b1, later_slot, 9, 1'b0, later_slot, 9, 1'b0, later_slot, 9);
    bench.check(expected.size() == 0, "setup makes no victim");
    bench.check(bench.u_dut.pending_q[0].valid && bench.u_dut.pending_q[1].valid,
                "two claims wait");

    // Overwrite symbol 5 and drop both claims of symbol 8, then symbol 6 and symbol 9
    cycle(1'b1, second_claim, 5, 1'b1, later_slot, 8, 1'b0, owner, 0);
    cycle(1'b1, second_claim, 6, 1'b1, later_slot, 9, 1'b0, owner, 0);
    bench.check(expected.size() == 6, $sformatf("six victims predicted, %0d", expected.size()));
    compare($sformatf("three victims in two cycles from slot %0d", base));
    bench.check(!bench.u_dut.pending_q[0].valid && !bench.u_dut.pending_q[1].valid,
                "no claim waits afterwards");
    bench.check(bench.sym_table[ring_pos(later_slot, 9)].written && (bench.sym_table[ring_pos(
                later_slot, 9)].abs_slot == later_slot), "the later slot's symbol 9 reads written");
    $display("progress: three victims in each of two cycles from slot %0d checked", base);
  endtask

  // A later slot's symbol that a pending claim does not wait for drops nothing, and the
  // symbol it waits for drops it
  task automatic drop_only_waiting(input abs_slot_t base);
    abs_slot_t claimant;
    abs_slot_t later_slot;

    claimant   = slot_plus(base, 1);
    later_slot = slot_plus(base, 3);

    claim_symbol(claimant, 9, 5);
    write_symbol(later_slot, 8);
    bench.check(expected.size() == 0, "a symbol not waited for predicts no victim");
    compare($sformatf("symbol 8 of slot %0d after a claim of symbol 9", later_slot));
    bench.check(bench.u_dut.pending_q[0].valid || bench.u_dut.pending_q[1].valid,
                "the claim still waits");

    write_symbol(later_slot, 9);
    bench.check(expected.size() == 1, $sformatf("one victim predicted, %0d", expected.size()));
    compare($sformatf("symbol 9 of slot %0d after a claim of symbol 9", later_slot));
    bench.check(!bench.u_dut.pending_q[0].valid && !bench.u_dut.pending_q[1].valid,
                "no claim waits afterwards");
    $display("progress: a claim dropped only by the symbol it waits for from slot %0d", base);
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "reb_own_victims_unit";
    cycle_count = 0;
    for (int unsigned pos = 0; pos < N_REB_POS; pos++) begin
      model_slot[pos] = '0;
      model_written[pos] = 1'b0;
      model_need[pos] = 0;
    end
    bench.start();

    // Run the case on both ring halves and across the slot wrap
    three_victims_twice(abs_slot_t'(100));
    three_victims_twice(abs_slot_t'(205));
    three_victims_twice(abs_slot_t'(ABS_SLOT_MOD - 2));
    drop_only_waiting(abs_slot_t'(300));
    drop_only_waiting(abs_slot_t'(ABS_SLOT_MOD - 1));

    bench.finish(test_name);
  end

endmodule
