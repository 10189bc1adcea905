// Slot renumbering against queued and in-flight descriptors

module pxo_test_renumber
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;
  localparam int unsigned FIRST_SLOT = 300;
  localparam longint SLOT_CLOCKS = 23040;
  localparam int unsigned JUMP = 10000;

  int unsigned tag;
  int unsigned late_expected;

  function automatic slot_desc_t make(input int unsigned slot);
    slot_desc_t d;
    tag++;
    d = desc_default(slot, tag);
    d.alloc.rb_start = 9'(tag % 16);
    d.alloc.rb_count = 9'd3;
    d.mode.sym_start = 4'd0;
    d.mode.sym_count = 4'd14;
    d.masks.dmrs_sym_mask = 14'b00_0000_0000_1000;
    return d;
  endfunction

  task automatic push(input int unsigned slot, input bit late, input string why);
    slot_desc_t  d;
    int unsigned seq;
    d = make(slot);
    tb.fw.pxo_slot(d, seq);
    if (late) begin
      tb.expect_late(d, seq);
      late_expected++;
    end else begin
      tb.expect_ok(d, seq, 1'b0);
    end
    $display("renumber: tag %0d for slot %0d expects %s (%s)", d.slot.tag, slot,
             late ? "LATE" : "OK", why);
  endtask

  task automatic expect_counts(input int unsigned queue, input int unsigned inflight,
                               input string when);
    int unsigned got_queue;
    int unsigned got_inflight;
    int unsigned comp;
    tb.fw.read_status(got_queue, got_inflight, comp);
    tb.check_eq(got_queue, queue, {"STATUS.QUEUE_COUNT ", when});
    tb.check_eq(got_inflight, inflight, {"STATUS.INFLIGHT_COUNT ", when});
  endtask

  // LATE_CNT and the in-flight count early in a slot tell which head was retired LATE
  task automatic expect_progress(input int unsigned k, input int unsigned slot,
                                 input int unsigned late_so_far, input int inflight,
                                 input string why);
    int unsigned queue;
    int unsigned got_inflight;
    int unsigned comp;
    logic [31:0] late_count;
    tb.wait_slot_point(k, 1, 0);
    tb.expect_abs_slot(slot, why);
    tb.apb.read(REG_LATE_CNT, late_count);
    tb.fw.read_status(queue, got_inflight, comp);
    $display("renumber: slot %0d started, LATE_CNT %0d, %0d in flight, %0d queued", slot,
             late_count, got_inflight, queue);
    tb.check_eq(late_count, late_so_far, {"LATE_CNT in slot ", why});
    if (inflight >= 0) begin
      tb.check_eq(got_inflight, inflight, {"STATUS.INFLIGHT_COUNT in slot ", why});
    end
  endtask

  // Both renumbering writes are refused and change nothing
  task automatic expect_refused(input string when);
    tb.apb.write_err(REG_ABS_SLOT, 32'd900);
    tb.apb.write_err(REG_SRCH_FRAME, 32'h0001_0005);
    tb.apb.read_check(REG_SRCH_FRAME, 32'h0, '1, {"SRCH_FRAME after a refused write ", when});
    $display("renumber: ABS_SLOT and SRCH_FRAME writes refused %s", when);
  endtask

  // Both renumbering writes are accepted with nothing in flight. SRCH_FRAME is written back to
  // zero, which no search uses here.
  task automatic expect_accepted(input int unsigned next, input string when);
    tb.fw.pxo_abs_slot(next);
    tb.apb.write(REG_SRCH_FRAME, 32'h0001_0005);
    tb.apb.read_check(REG_SRCH_FRAME, 32'h0001_0005, '1, {"SRCH_FRAME after a write ", when});
    tb.apb.write(REG_SRCH_FRAME, 32'h0);
    $display("renumber: ABS_SLOT and SRCH_FRAME writes accepted %s", when);
  endtask

  // Poll until the in-flight table is empty, within a bound of cycles, then check the queue
  task automatic wait_drained(input int unsigned queue_expected, input longint bound,
                              input string what);
    int unsigned queue;
    int unsigned inflight;
    int unsigned comp;
    longint      start;
    start = tb.apb.cycle;
    forever begin
      tb.fw.read_status(queue, inflight, comp);
      if (inflight == 0) begin
        break;
      end
      if (tb.apb.cycle - start > bound) begin
        tb.fail($sformatf("%0d slots still in flight after %0d cycles (%s)", inflight, bound,
                          what));
      end
      tb.run_cycles(50);
    end
    tb.check_eq(queue, queue_expected, {"STATUS.QUEUE_COUNT after ", what});
  endtask

  initial begin
    if (tb.test_is("top_slot_renumber")) begin
      logic [31:0] value;
      logic [IRQ_W-1:0] irq_status;
      int unsigned renumbered;

      tag = 0;
      late_expected = 0;
      tb.dog.set_limit(64'd30 * SLOT_CLOCKS);
      tb.setup_basic(FFT, N_RB, FIRST_SLOT);

      // Writes before the first slot start cost no slot, and the last one numbers that slot.
      // Queued descriptors do not refuse them.
      push(FIRST_SLOT, 1'b0, "first slot after reset");
      push(FIRST_SLOT + 2, 1'b0, "two slots early, waits");
      tb.apb.write(REG_ABS_SLOT, 32'd900);
      tb.apb.read_check(REG_ABS_SLOT, 32'd0, '1, "ABS_SLOT before the first slot start");
      tb.fw.pxo_abs_slot(FIRST_SLOT);
      tb.fw.pxo_enable();

      // Refused with a slot in flight and a descriptor queued
      tb.wait_slot_point(0, 1, 0);
      expect_counts(1, 1, "in slot 300");
      expect_refused("with one descriptor queued and one in flight");

      // Accepted with only the queued one. Writing the number the counter would take anyway
      // is a step forward by one over clean halves, so slot 302 is still processed.
      tb.wait_slot_point(1, 0, 0);
      wait_drained(1, SLOT_CLOCKS, "slot 300 draining");
      tb.expect_abs_slot(FIRST_SLOT + 1, "after the refused writes");
      expect_accepted(FIRST_SLOT + 2, "with one descriptor queued");

      // Refused with only a slot in flight
      tb.wait_slot_point(2, 1, 0);
      expect_counts(0, 1, "in slot 302");
      expect_refused("with one slot in flight");

      // Accepted with four descriptors queued for slots 10,000 on. Under the old numbers they
      // are later than slot 303 and wait. The step of 10,000 marks both halves stale, so the
      // first two are retired LATE and the third is the first processed.
      wait_drained(0, 64'd2 * SLOT_CLOCKS, "slot 302 draining");
      tb.expect_abs_slot(FIRST_SLOT + 3, "before the renumbering");
      renumbered = FIRST_SLOT + 3 + JUMP;
      push(renumbered, 1'b1, "first slot of the new numbering, stale half");
      push(renumbered + 1, 1'b1, "second slot of the new numbering, stale half");
      push(renumbered + 2, 1'b0, "first slot whose half ran a whole new slot");
      push(renumbered + 3, 1'b0, "second clean slot");
      expect_counts(4, 0, "before the renumbering");
      tb.fw.pxo_abs_slot(renumbered);
      $display("renumber: ABS_SLOT %0d accepted with four descriptors queued", renumbered);
      expect_progress(4, renumbered, 1, 0, "10,303 after the write");
      expect_progress(5, renumbered + 1, 2, 0, "10,304 after the write");
      expect_progress(6, renumbered + 2, 2, 1, "10,305 after the write");
      expect_progress(7, renumbered + 3, 2, -1, "10,306 after the write");
      wait_drained(0, 64'd2 * SLOT_CLOCKS, "slot 10,306 draining");

      // Renumber onto a slot number the buffer holds, with a disable and enable between
      renumbered = FIRST_SLOT + 5 + JUMP;
      tb.fw.pxo_disable();
      tb.apb.write(REG_ABS_SLOT, 32'(renumbered));
      push(renumbered, 1'b1, "same number as a slot in the buffer, stale half");
      push(renumbered + 1, 1'b1, "stale half after the renumbering");
      push(renumbered + 2, 1'b0, "first clean slot after the renumbering");
      tb.fw.pxo_enable();
      expect_progress(0, renumbered, 3, 0, "10,305 after the disable and the write");
      expect_progress(1, renumbered + 1, 4, 0, "10,306 after the disable and the write");
      expect_progress(2, renumbered + 2, 4, 1, "10,307 after the disable and the write");
      tb.wait_slot_point(3, 1, 0);
      wait_drained(0, 64'd2 * SLOT_CLOCKS, "the clean slot draining");
      tb.wait_all(64'd2 * SLOT_CLOCKS, "every record before the soft reset");

      // After a soft reset the buffer is empty, so a write before the first start costs nothing
      tb.fw.pxo_soft_reset();
      tb.fw.pxo_abs_slot(FIRST_SLOT + 50);
      push(FIRST_SLOT + 50, 1'b0, "first slot after a soft reset");
      push(FIRST_SLOT + 51, 1'b0, "second slot after a soft reset");
      tb.fw.pxo_enable();
      tb.wait_slot_point(2, 1, 0);
      tb.wait_all(64'd3 * SLOT_CLOCKS, "every record");

      tb.apb.read(REG_LATE_CNT, value);
      tb.check_eq(value, late_expected, "LATE_CNT");
      tb.apb.read(REG_OVERRUN_CNT, value);
      tb.check_eq(value, 0, "OVERRUN_CNT");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_LATE], "IRQ_STATUS.LATE not set by the stale halves");
      tb.check(!irq_status[IRQ_REB_OVERRUN], "IRQ_STATUS.REB_OVERRUN set");
      $display("renumber: %0d LATE records as the slot numbering rule gives", late_expected);
      tb.pass();
    end
  end

endmodule
