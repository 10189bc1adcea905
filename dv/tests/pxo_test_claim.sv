// Buffer claim in the cycle after a done record

module pxo_test_claim
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;
  localparam int unsigned FIRST_SLOT = 300;
  localparam longint SLOT_CLOCKS = 23040;
  localparam int unsigned PACE = 3;

  // Pushes before the cut-off that the sweep makes, one per slot
  localparam int unsigned SWEEP = 5;

  // Falling edges since time zero
  longint edges;
  initial edges = 0;
  always @(negedge tb.clk) begin
    edges = edges + 1;
  end

  int unsigned slot_index;
  int unsigned tag;
  int unsigned late_expected;
  int unsigned ok_expected;

  // Falling edge of the first cycle after the first vector of slot k was accepted
  task automatic slot_edge(input int unsigned k, output longint first_edge);
    tb.wait_slot_point(k, 0, 1);
    tb.check_eq(tb.ant.accepted_min(), tb.slot_vector(k) + 1,
                $sformatf("vectors accepted when slot %0d was reached", k));
    @(negedge tb.clk);
    #1ps;
    first_edge = edges;
  endtask

  function automatic slot_desc_t make(input int unsigned slot, input int unsigned first_dmrs);
    slot_desc_t d;
    d = desc_default(slot, tag);
    d.alloc.rb_start = 9'(tag % 16);
    d.alloc.rb_count = 9'd2;
    d.mode.sym_start = 4'd2;
    d.mode.sym_count = 4'd12;
    d.masks.dmrs_sym_mask = 14'(1) << first_dmrs;
    return d;
  endfunction

  // Push a descriptor for the slot in progress at a clock offset from the slot's first vector
  // and report whether it was retired LATE, judged from LATE_CNT
  task automatic push_at(input longint offset, input int unsigned first_dmrs,
                         output slot_desc_t d, output int unsigned seq, output bit late);
    longint      start;
    logic [31:0] queue_status;
    logic [31:0] late_before;
    logic [31:0] late_after;
    bit          err;
    slot_index++;
    tag++;
    slot_edge(slot_index, start);
    d = make(FIRST_SLOT + slot_index, first_dmrs);
    tb.fw.pxo_stage(d);
    tb.apb.read(REG_QUEUE_STATUS, queue_status);
    tb.check_eq(queue_status[4:0], 0, "queue count before a timed push");
    seq = queue_status[31:16];
    tb.apb.read(REG_LATE_CNT, late_before);
    tb.apb.write_at(start + offset, REG_DESC_PUSH, 32'h1, err);
    tb.check(!err, $sformatf("push at offset %0d refused", offset));
    tb.fw.pushes++;
    tb.run_cycles(4);
    tb.apb.read(REG_LATE_CNT, late_after);
    late = (late_after != late_before);
    $display("claim: slot %0d, push %0d clocks after the first vector, DMRS at %0d: %s",
             d.slot.abs_slot, offset, first_dmrs, late ? "LATE" : "dispatched");
  endtask

  // Record the expectation of a probe from its observed dispatch decision
  task automatic expect_probe(input slot_desc_t d, input int unsigned seq, input bit late);
    if (late) begin
      tb.expect_late(d, seq);
      late_expected++;
    end else begin
      tb.expect_ok(d, seq, 1'b0);
      ok_expected++;
    end
  endtask

  // Latest push offset that still dispatches a descriptor whose first DMRS symbol is sym
  task automatic find_cut_off(input int unsigned sym, output longint last_ok);
    longint      low;
    longint      high;
    longint      middle;
    slot_desc_t  d;
    int unsigned seq;
    bit          late;

    // The symbol cannot be written before its last sample has arrived, so low dispatches.
    // Four symbols later it must be written, which the first probe confirms.
    low = longint'(PACE) * sym_offset(FFT, sym + 1);
    high = longint'(PACE) * sym_offset(FFT, sym + 5);
    push_at(high, sym, d, seq, late);
    expect_probe(d, seq, late);
    tb.check(late, $sformatf("descriptor with DMRS at %0d dispatched %0d clocks into its slot",
                             sym, high));

    // Halve the range between the last dispatch and the first LATE, one probe per slot
    while (high - low > 1) begin
      middle = (low + high) / 2;
      push_at(middle, sym, d, seq, late);
      expect_probe(d, seq, late);
      if (late) begin
        high = middle;
      end else begin
        low = middle;
      end
    end
    last_ok = low;
    $display("claim: cut-off for DMRS at symbol %0d is a push %0d clocks after the first vector",
             sym, last_ok);
  endtask

  task automatic check_no_overrun(input string when);
    logic [IRQ_W-1:0] irq_status;
    logic [31:0]      overruns;
    tb.fw.irq_status(irq_status);
    tb.check(!irq_status[IRQ_REB_OVERRUN], {"IRQ_STATUS.REB_OVERRUN set ", when});
    tb.apb.read(REG_OVERRUN_CNT, overruns);
    tb.check_eq(overruns, 0, {"OVERRUN_CNT ", when});
  endtask

  initial begin
    if (tb.test_is("top_claim_after_done")) begin
      longint      cut_off;
      slot_desc_t  d;
      int unsigned seq;
      bit          late;
      logic [31:0] value;

      slot_index = 0;
      tag = 0;
      late_expected = 0;
      ok_expected = 0;
      tb.dog.set_limit(64'd40 * SLOT_CLOCKS);
      tb.setup_basic(FFT, N_RB, FIRST_SLOT);
      tb.fw.pxo_enable();

      // Find the cut-off of a descriptor whose first DMRS symbol is 2
      find_cut_off(2, cut_off);

      // Sweep the push over the last cycles before the cut-off. A push in cycle n dispatches in
      // n + 1 and claims in n + 2, so the claims land from four cycles before up to the first
      // cycle in which the buffer table shows symbol 2 written. The done record of symbol 2
      // arrives at least one cycle before that cycle and, by the buffer's two-cycle table
      // update, within these four, so one claim lands in the cycle after it. Each descriptor
      // claims symbol 2 as its first DMRS symbol, and each must complete OK.
      for (int k = SWEEP - 1; k >= 0; k--) begin
        push_at(cut_off - k, 2, d, seq, late);
        tb.check(!late, $sformatf("push %0d clocks before the cut-off retired LATE", k));
        tb.expect_ok(d, seq, 1'b0);
        ok_expected++;
      end

      // The same claims where symbol 2 is a data symbol and the first DMRS symbol is 3
      for (int k = SWEEP - 1; k >= 0; k--) begin
        push_at(cut_off - k, 3, d, seq, late);
        tb.check(!late, $sformatf("DMRS at 3, push %0d before the symbol 2 cut-off: LATE", k));
        tb.expect_ok(d, seq, 1'b0);
        ok_expected++;
      end

      // Two more slots, so that an overrun left by a lost need shows in the slot two later
      for (int k = 0; k < 2; k++) begin
        push_at(longint'(PACE) * 200, 2, d, seq, late);
        tb.check(!late, "descriptor pushed early in its slot retired LATE");
        tb.expect_ok(d, seq, 1'b0);
        ok_expected++;
      end
      tb.wait_slot_point(slot_index + 3, 0, 0);
      tb.wait_all(64'd3 * SLOT_CLOCKS, "every probe and claim");

      check_no_overrun("after claims around the done record");
      tb.apb.read(REG_LATE_CNT, value);
      tb.check_eq(value, late_expected, "LATE_CNT");
      $display("claim: %0d descriptors dispatched OK, %0d LATE probes, no overrun",
               ok_expected, late_expected);
      tb.pass();
    end
  end

endmodule
