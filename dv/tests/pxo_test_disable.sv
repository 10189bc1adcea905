// Disable with slots queued and in flight

module pxo_test_disable
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;
  localparam int unsigned FIRST_SLOT = 400;
  localparam longint SLOT_CLOCKS = 23040;
  localparam logic [11:0] REG_SEL_DS_THR = REG_WIN_CHEST + 12'h000;
  localparam logic [11:0] REG_SEL_SNR_THR = REG_WIN_CHEST + 12'h004;

  // Locked registers and the values that setup left in them
  typedef struct {
    logic [11:0] addr;
    string       name;
    logic [31:0] value;
  } locked_reg_t;

  locked_reg_t locked[$];
  int unsigned tag;

  function automatic void add(input logic [11:0] addr, input string name,
                              input logic [31:0] value);
    locked_reg_t entry;
    entry.addr = addr;
    entry.name = name;
    entry.value = value;
    locked.push_back(entry);
  endfunction

  function automatic slot_desc_t make(input int unsigned slot);
    slot_desc_t d;
    tag++;
    d = desc_default(slot, tag);
    d.alloc.rb_start = 9'(2 * (tag % 8));
    d.alloc.rb_count = 9'd4;
    return d;
  endfunction

  // Every locked register refuses a write and keeps its value. ABS_SLOT and SRCH_FRAME are
  // refused only with a slot in flight.
  task automatic expect_locked(input bit inflight, input string when);
    foreach (locked[i]) begin
      tb.apb.write_err(locked[i].addr, ~locked[i].value);
      tb.apb.read_check(locked[i].addr, locked[i].value, '1,
                        $sformatf("%s after a refused write %s", locked[i].name, when));
    end
    if (inflight) begin
      tb.apb.write_err(REG_ABS_SLOT, 32'd1000);
      tb.apb.write_err(REG_SRCH_FRAME, 32'h0000_0003);
      tb.apb.read_check(REG_SRCH_FRAME, 32'h0, '1, {"SRCH_FRAME after a refused write ", when});
      $display("disable: locked registers, ABS_SLOT and SRCH_FRAME refused %s", when);
    end else begin
      $display("disable: locked registers refused %s", when);
    end
  endtask

  // Every locked register takes a write again, rewritten with its own value. The ring writes
  // restart both ring pointers, and the scoreboard with them.
  task automatic expect_unlocked(input string when);
    foreach (locked[i]) begin
      tb.apb.write(locked[i].addr, locked[i].value);
    end
    tb.sb.ring_restart();
    tb.apb.read_check(REG_RING_WPTR, 32'h0, '1, {"RING_WPTR after the ring writes ", when});
    $display("disable: locked registers writable %s", when);
  endtask

  task automatic expect_status(input bit enabled, input int unsigned queue,
                               input int unsigned inflight, input string when);
    logic [31:0] status;
    tb.apb.read(REG_STATUS, status);
    tb.check_eq(status[1], enabled, {"STATUS.ENABLED ", when});
    tb.check_eq(status[8:4], queue, {"STATUS.QUEUE_COUNT ", when});
    tb.check_eq(status[19:16], inflight, {"STATUS.INFLIGHT_COUNT ", when});
  endtask

  // Poll until the in-flight table is empty, within a bound of cycles
  task automatic wait_drained(input longint bound, input string what);
    logic [31:0] status;
    longint      start;
    start = tb.apb.cycle;
    forever begin
      tb.apb.read(REG_STATUS, status);
      if (status[19:16] == 0) begin
        break;
      end
      if (tb.apb.cycle - start > bound) begin
        tb.fail($sformatf("%0d slots still in flight after %0d cycles (%s)", status[19:16],
                          bound, what));
      end
      tb.run_cycles(50);
    end
  endtask

  initial begin
    if (tb.test_is("top_disable_inflight")) begin
      slot_desc_t  whole;
      slot_desc_t  stuck;
      slot_desc_t  behind;
      slot_desc_t  queued;
      slot_desc_t  discarded;
      int unsigned seq;
      int unsigned bursts;
      int unsigned current;
      int unsigned overruns;
      logic [31:0] value;
      logic [IRQ_W-1:0] irq_status;

      tag = 0;
      tb.dog.set_limit(64'd20 * SLOT_CLOCKS);
      tb.setup_basic(FFT, N_RB, FIRST_SLOT);
      add(REG_CARRIER, "CARRIER", 32'(N_RB) << 16 | 32'(FFT));
      add(REG_F0_PHASE, "F0_PHASE", 32'h0);
      add(REG_SSB_CENTER, "SSB_CENTER", 32'h0);
      add(REG_TIMING, "TIMING", 32'h0004_0000);
      add(REG_RING_BASE, "RING_BASE", 32'h1000_0000);
      add(REG_RING_SIZE, "RING_SIZE", 32'd64);
      add(REG_SEL_DS_THR, "SEL_DS_THR", 32'hF8D6_FCC5);
      add(REG_SEL_SNR_THR, "SEL_SNR_THR", 32'h000E_141D);

      // A slot whose symbols are all in the buffer when the datapath is disabled
      whole = make(FIRST_SLOT);
      tb.fw.pxo_slot(whole, seq);
      tb.expect_ok(whole, seq, 1'b0);
      tb.sink.mode = SINK_HOLD;
      tb.fw.pxo_enable();
      tb.wait_slot_point(1, 4, 0);
      tb.fw.pxo_disable();
      expect_status(1'b0, 0, 1, "after a disable with the sink held");
      expect_locked(1'b1, "with a whole slot in flight");

      // It completes as usual while disabled, and the lock ends with it
      bursts = tb.mem.bursts.size();
      tb.sink.mode = SINK_READY;
      tb.wait_all(64'd2 * SLOT_CLOCKS, "the slot in flight at the disable");
      tb.check_eq(tb.mem.bursts.size(), bursts + 1, "records written while disabled");
      expect_status(1'b0, 0, 0, "after the slot completed");
      expect_unlocked("with the queue and the table empty");

      // A queued descriptor keeps the lock while disabled
      stuck = make(FIRST_SLOT + 2);
      tb.fw.pxo_slot(stuck, seq);
      tb.expect_overrun(stuck, seq);
      behind = make(FIRST_SLOT + 2);
      tb.fw.pxo_slot(behind, seq);
      tb.expect_ok(behind, seq, 1'b1);
      queued = make(FIRST_SLOT + 4);
      tb.fw.pxo_slot(queued, seq);
      tb.expect_ok(queued, seq, 1'b1);
      expect_status(1'b0, 3, 0, "with three descriptors queued while disabled");
      expect_locked(1'b0, "with descriptors queued");

      // With nothing in flight ABS_SLOT and SRCH_FRAME take writes. The slot after the cut
      // slot 401 is written as 402, a step forward by one over clean halves, so the queued
      // descriptors keep their outcomes. SRCH_FRAME goes back to zero, which no search uses.
      tb.fw.pxo_abs_slot(FIRST_SLOT + 2);
      tb.apb.write(REG_SRCH_FRAME, 32'h0000_0003);
      tb.apb.read_check(REG_SRCH_FRAME, 32'h3, '1, "SRCH_FRAME with descriptors queued");
      tb.apb.write(REG_SRCH_FRAME, 32'h0);
      $display("disable: ABS_SLOT and SRCH_FRAME accepted with descriptors queued");

      // Disable inside slot 402: its descriptors wait for symbols that never come
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 6, 0);
      tb.fw.pxo_disable();
      expect_status(1'b0, 1, 2, "after a disable inside slot 402");
      bursts = tb.mem.bursts.size();
      tb.run_cycles(2 * SLOT_CLOCKS);
      tb.check_eq(tb.mem.bursts.size(), bursts, "records written while the slots wait");
      expect_status(1'b0, 1, 2, "two slots after the disable");
      tb.expect_abs_slot(FIRST_SLOT + 2, "while disabled");
      expect_locked(1'b1, "with slots waiting for missing symbols");

      // A new enable writes the ring half again, so slot 402 completes OVERRUN with its count
      tb.fw.pxo_enable();
      tb.wait_slot_point(3, 0, 0);
      tb.wait_all(64'd3 * SLOT_CLOCKS, "the slots that waited");
      overruns = 0;
      foreach (tb.mem.bursts[i]) begin
        comp_rec_t rec;
        rec = rec_from_words(tb.mem.bursts[i].words);
        if (rec.status == ST_OVERRUN) begin
          overruns++;
        end
      end
      tb.apb.read(REG_OVERRUN_CNT, value);
      tb.check_eq(value, overruns, "OVERRUN_CNT against OVERRUN records");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_REB_OVERRUN], "IRQ_STATUS.REB_OVERRUN not set by the waiting slot");
      $display("disable: %0d records OVERRUN after the new enable", overruns);
      wait_drained(SLOT_CLOCKS, "the slots after the new enable");

      // A soft reset discards a slot that waits, without a record
      tb.fw.current_slot(current);
      discarded = make(current + 2);
      tb.fw.pxo_slot(discarded, seq);
      tb.sb.expect_slot(discarded.slot.tag, discarded.slot.abs_slot, desc_llr_count(discarded),
                        1'b1);
      tb.wait_slot_point(current + 2 - (FIRST_SLOT + 3), 6, 0);
      tb.fw.pxo_disable();
      expect_status(1'b0, 0, 1, "after a disable inside the slot to be discarded");
      bursts = tb.mem.bursts.size();
      tb.fw.pxo_soft_reset();
      tb.run_cycles(1000);
      tb.check_eq(tb.mem.bursts.size(), bursts, "records after the soft reset");
      expect_status(1'b0, 0, 0, "after the soft reset");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_SOFT_RESET_DONE], "IRQ_STATUS.SOFT_RESET_DONE not set");
      expect_unlocked("after the soft reset");
      tb.wait_all(64'd1 * SLOT_CLOCKS, "every record");
      tb.pass();
    end
  end

endmodule
