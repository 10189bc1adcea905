// Soft reset in mid-slot with the sink stalled and a record burst open

module pxo_test_soft_reset
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned NEXT_TAG = 8'h12;

  // The soft reset comes inside slot 100 and keeps the slot counter, so the next slot would be
  // 101. ABS_SLOT is then written to 100 with the descriptor for 101 queued, so the first slot
  // after the soft reset is 100 and the descriptor waits one slot.
  localparam int unsigned NEXT_SLOT = 101;
  localparam int unsigned RESTART_SLOT = 100;

  // Watch the sample ports from the release of the last hold until the clear is over
  int unsigned low_cycles;
  int unsigned low_runs;

  task automatic check_draining(input string when);
    logic [31:0] ctrl;
    logic [31:0] status;
    tb.apb.read(REG_CTRL, ctrl);
    tb.apb.read(REG_STATUS, status);
    tb.check(ctrl[1] == 1'b1, {"CTRL.SOFT_RESET reads 0 ", when});
    tb.check(ctrl[0] == 1'b1, {"CTRL.ENABLE cleared before the end of the soft reset, ", when});
    tb.check(status[0] == 1'b1, {"STATUS.SR_BUSY reads 0 ", when});
  endtask

  // Issue the push so that its access phase falls in the first cycle after the clear, seen
  // from the first clear cycle at a falling edge
  task automatic push_after_clear(output bit refused);
    logic [31:0] rdata;
    forever begin
      @(negedge tb.clk);
      if (tb.s_axis_ant_tready == '0) begin
        break;
      end
    end
    @(negedge tb.clk);
    tb.apb.issue(1'b1, REG_DESC_PUSH, 32'h1, 4'hF, rdata, refused);
  endtask

  task automatic watch_clear(input int unsigned cycles);
    logic [N_ANT-1:0] ready;
    logic [N_ANT-1:0] previous;
    low_cycles = 0;
    low_runs = 0;
    previous = '1;
    for (int unsigned i = 0; i < cycles; i++) begin
      @(negedge tb.clk);
      ready = tb.s_axis_ant_tready;
      if (ready != '0 && ready != '1) begin
        tb.fail($sformatf("sample ports disagree on tready: %04b", ready));
      end
      if (ready == '0) begin
        low_cycles++;
        if (previous != '0) begin
          low_runs++;
        end
      end
      previous = ready;
    end
  endtask

  initial begin
    if (tb.test_is("top_soft_reset")) begin
      slot_desc_t  next_desc;
      int unsigned seq;
      int unsigned queue;
      int unsigned inflight;
      int unsigned comp;
      int unsigned current;
      bit          refused;
      logic [31:0] value;
      logic [IRQ_W-1:0] irq_status;
      llr_slot_t   cut;

      tb.dog.set_limit(64'd12 * 23040);
      scene.mid_slot_held(64'd2 * 23040, 1'b0);

      // Start the soft reset with the beat held and the burst open
      tb.fw.pxo_soft_reset_start();
      check_draining("while the LLR beat is held");
      tb.fw.pxo_stage(scene.open_desc);
      tb.fw.pxo_push(1'b1, seq);
      tb.fw.queue_count(queue);
      tb.check_eq(queue, 0, "queue count after a push during the soft reset");
      tb.apb.write_err(REG_TIMING, 32'h0000_0010);
      tb.apb.read_check(REG_TIMING, 32'h0004_0000, '1, "TIMING after a locked write");
      tb.apb.write(REG_IRQ_ENABLE, 32'h7F);
      tb.apb.read_check(REG_IRQ_ENABLE, 32'h7F, '1, "IRQ_ENABLE written during the soft reset");
      tb.apb.write(REG_CTRL, 32'h1);

      // Stage the next descriptor now so that it can be pushed in the first cycle after
      next_desc = desc_default(NEXT_SLOT, NEXT_TAG);
      tb.fw.pxo_stage(next_desc);
      tb.run_cycles(500);
      tb.check(tb.sink.beat_waiting(), "held LLR beat dropped during the soft reset");
      check_draining("after 500 cycles with the beat held");

      // Let the sink take the held beat, then expect exactly the abort beat
      tb.sink.release_stall();
      tb.run_cycles(200);
      tb.check(tb.sink.slots.size() == 1, $sformatf("%0d LLR slots closed, expected 1",
                                                    tb.sink.slots.size()));
      cut = tb.sink.slots[0];
      tb.check(cut.tag == scene.OPEN_TAG && cut.aborted && !cut.hard_cut,
               "open slot not closed by an abort beat");
      tb.check_eq(cut.beats, 5, "beats of the cut slot (3, the held one, the abort beat)");
      tb.check_eq(cut.llr_count, 4 * LLR_PER_BEAT, "LLRs of the cut slot");
      check_draining("with the record burst still open");
      tb.check(tb.s_axis_ant_tready == '1, "sample ports left ready low before the clear");

      // Release the burst and push in the first cycle after the clear
      tb.mem.w_stall_beat = -1;
      fork
        watch_clear(400);
        push_after_clear(refused);
      join
      tb.check(!refused, "push in the first cycle after the soft reset was refused");
      tb.check_eq(low_runs, 1, "runs of sample ready low during the clear");
      tb.check_eq(low_cycles, 2, "cycles of sample ready low during the clear");
      tb.check_eq(tb.mem.bursts.size(), 1, "record bursts after the drain");
      tb.check_eq(tb.mem.aw_count, 1, "record addresses issued");
      tb.expect_ok(next_desc, seq, 1'b0);

      // Registers after the soft reset
      tb.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after the soft reset");
      tb.fw.read_status(queue, inflight, comp);
      tb.check_eq(queue, 1, "queue count after the push");
      tb.check_eq(inflight, 0, "in-flight count after the soft reset");
      tb.check_eq(comp, 0, "completion FIFO count after the soft reset");
      tb.apb.read(REG_STATUS, value);
      tb.check(value[2:0] == 3'b000, $sformatf("STATUS %08h after the soft reset", value));
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_SOFT_RESET_DONE], "SOFT_RESET_DONE not set");
      tb.apb.read_check(REG_RING_WPTR, 32'd1, '1, "RING_WPTR after the drained burst");
      tb.apb.read_check(REG_LATE_CNT, 32'd1, '1, "LATE_CNT kept by the soft reset");
      tb.apb.read_check(REG_CARRIER, 32'h0018_0000, '1, "CARRIER kept");
      tb.apb.read_check(REG_TIMING, 32'h0004_0000, '1, "TIMING kept");
      tb.apb.read_check(REG_RING_BASE, 32'h1000_0000, '1, "RING_BASE kept");
      tb.apb.read_check(REG_RING_SIZE, 32'd64, '1, "RING_SIZE kept");
      tb.apb.read_check(REG_IRQ_ENABLE, 32'h7F, '1, "IRQ_ENABLE kept");

      // Renumber with the descriptor queued and run from a clean start. A write before the
      // first slot start after a soft reset costs no slot.
      tb.ant.stop();
      tb.fw.pxo_abs_slot(RESTART_SLOT);
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 1, 0);
      tb.fw.current_slot(current);
      tb.check_eq(current, RESTART_SLOT, "ABS_SLOT in the first slot after the soft reset");
      tb.fw.read_status(queue, inflight, comp);
      tb.check_eq(queue, 1, "queue count while the descriptor for the next slot waits");
      tb.check_eq(inflight, 0, "in-flight count while the descriptor waits");
      tb.wait_all(64'd3 * 23040, "the slot after the soft reset");
      tb.pass();
    end
  end

endmodule
