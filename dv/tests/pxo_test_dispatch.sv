// Descriptor ordering against the slot in progress

module pxo_test_dispatch
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;

  int unsigned late_expected;

  function automatic slot_desc_t make(input int unsigned slot, input int unsigned tag);
    slot_desc_t d;
    d = desc_default(slot, tag);
    d.alloc.rb_start = 9'(tag % 8);
    d.alloc.rb_count = 9'd3;
    if (tag == 3) begin
      d.mode.sym_start = 4'd0;
      d.mode.sym_count = 4'd14;
    end
    return d;
  endfunction

  // Push a descriptor and record what it must produce
  task automatic push(input int unsigned slot, input int unsigned tag, input bit late,
                      input string why);
    slot_desc_t d;
    int unsigned seq;
    d = make(slot, tag);
    tb.fw.pxo_slot(d, seq);
    if (late) begin
      tb.expect_late(d, seq);
      late_expected++;
    end else begin
      tb.expect_ok(d, seq, 1'b0);
    end
    $display("dispatch: tag %0d for slot %0d expects %s (%s)", tag, slot, late ? "LATE" : "OK",
             why);
  endtask

  // Push a descriptor that a soft reset will discard, so it has no record
  task automatic push_discarded(input int unsigned slot, input int unsigned tag,
                                input string why);
    slot_desc_t d;
    int unsigned seq;
    d = make(slot, tag);
    tb.fw.pxo_slot(d, seq);
    $display("dispatch: tag %0d for slot %0d (%s)", tag, slot, why);
  endtask

  // Drain the records, discard the waiting descriptor with a soft reset and set the next slot,
  // which a write before the first slot start does without renumbering
  task automatic restart(input int unsigned next);
    tb.wait_all(64'd3 * 23040, "every record before the soft reset");
    tb.fw.pxo_soft_reset();
    expect_queue(0, "after the soft reset");
    tb.fw.pxo_abs_slot(next);
  endtask

  task automatic expect_queue(input int unsigned count, input string when);
    int unsigned queue;
    int unsigned inflight;
    int unsigned comp;
    tb.fw.read_status(queue, inflight, comp);
    tb.check_eq(queue, count, {"STATUS.QUEUE_COUNT ", when});
  endtask

  task automatic expect_inflight(input int unsigned count, input string when);
    int unsigned queue;
    int unsigned inflight;
    int unsigned comp;
    tb.fw.read_status(queue, inflight, comp);
    tb.check_eq(inflight, count, {"STATUS.INFLIGHT_COUNT ", when});
  endtask

  // Wait until a point of slot k after enable
  task automatic at(input int unsigned k, input int unsigned sym, input int unsigned extra);
    tb.wait_slot_point(k, sym, extra);
  endtask

  initial begin
    if (tb.test_is("top_dispatch")) begin
      logic [31:0] late_count;
      logic [IRQ_W-1:0] irq_status;
      late_expected = 0;
      tb.dog.set_limit(64'd30 * 23040);
      tb.setup_basic(FFT, N_RB, 100);
      tb.sink.set_random(30, tb.test_seed());

      // Before enable: one for the first slot, one three slots early
      push(100, 1, 1'b0, "first slot");
      push(103, 2, 1'b0, "three slots early, waits");
      tb.fw.pxo_enable();

      at(1, 0, 300);
      tb.expect_abs_slot(101, "in the second slot");
      expect_queue(1, "while an early descriptor waits");
      at(2, 0, 300);
      expect_queue(1, "while an early descriptor waits");
      at(3, 0, 300);
      tb.expect_abs_slot(103, "in slot 103");
      expect_queue(0, "after the early descriptor's slot started");

      // Same slot, before and after the first DMRS symbol. Tag 3 maps data from symbol 0,
      // and it is pushed when symbols 0 and 1 are in the buffer but the DMRS at symbol 2 is
      // not, so its claim finds written symbols. Their needs must fall back to zero when they
      // are read, or the slot two later raises REB_OVERRUN (checked at the end).
      at(4, 2, 350);
      push(104, 3, 1'b0, "slot in progress, symbols 0 and 1 written, before the DMRS at symbol 2");
      at(5, 7, 0);
      push(105, 4, 1'b1, "slot in progress, five symbols after its DMRS symbol");

      // Late by 1 and 11, early by 12. With nothing in flight ABS_SLOT takes 118 while the
      // early one waits. A step forward by 11 over clean halves costs no slot, so it is
      // judged against the new number and processed in the next slot.
      at(6, 0, 200);
      push(105, 5, 1'b1, "late by one slot");
      push(95, 6, 1'b1, "late by eleven slots");
      push(118, 7, 1'b0, "twelve slots early, processed after ABS_SLOT is written");
      at(7, 0, 300);
      expect_queue(1, "while a descriptor twelve slots early waits");
      expect_inflight(0, "before the ABS_SLOT write");
      tb.fw.pxo_abs_slot(118);
      at(8, 0, 300);
      tb.expect_abs_slot(118, "after an ABS_SLOT write with a descriptor queued");
      expect_queue(0, "after the renumbered slot started");
      restart(130);
      push(130, 12, 1'b0, "first slot after the soft reset");
      tb.fw.pxo_enable();

      // Half-range edges, the one counted as earlier pushed first so that it reaches the head
      at(1, 0, 200);
      tb.expect_abs_slot(131, "in the second slot after the soft reset");
      push(slot_add(131, 10240), 9, 1'b1, "exactly 10,240 slots later counts as earlier");
      push_discarded(slot_add(131, 10239), 8, "10,239 slots later, waits until a soft reset");
      at(2, 0, 300);
      expect_queue(1, "while a descriptor 10,239 slots later waits");
      at(3, 0, 300);
      expect_queue(1, "while a descriptor 10,239 slots later waits");

      // Across the wrap of 20,480
      restart(ABS_SLOT_MOD - 1);
      tb.fw.pxo_enable();
      at(0, 0, 200);
      tb.expect_abs_slot(ABS_SLOT_MOD - 1, "in slot 20,479");
      push(0, 10, 1'b0, "slot 0 from slot 20,479, waits");
      at(1, 0, 300);
      tb.expect_abs_slot(0, "after the wrap");
      expect_queue(0, "after slot 0 started");
      at(2, 0, 200);
      push(ABS_SLOT_MOD - 1, 11, 1'b1, "slot 20,479 from slot 1, late across the wrap");

      tb.wait_all(64'd3 * 23040, "every record and LLR slot");
      tb.apb.read(REG_LATE_CNT, late_count);
      tb.check_eq(late_count, late_expected, "LATE_CNT");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_LATE] && irq_status[IRQ_COMPLETION],
               $sformatf("IRQ_STATUS %02h lacks LATE or COMPLETION", irq_status));
      tb.check(!irq_status[IRQ_REB_OVERRUN] && !irq_status[IRQ_INPUT_OVERFLOW],
               $sformatf("IRQ_STATUS %02h has REB_OVERRUN or INPUT_OVERFLOW", irq_status));
      tb.pass();
    end
  end

endmodule
