// REB overrun under a held sink

module pxo_test_overrun
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  initial begin
    if (tb.test_is("top_overrun")) begin
      slot_desc_t  victim;
      slot_desc_t  after;
      int unsigned seq_victim;
      int unsigned seq_after;
      logic [31:0] value;
      logic [IRQ_W-1:0] irq_status;

      tb.dog.set_limit(64'd14 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.sink.mode = SINK_HOLD;

      // Full band of slot 100, and a later slot that must come through clean
      victim = desc_default(100, 8'h31);
      victim.alloc.rb_count = 9'd24;
      victim.mode.layers = 3'd2;
      victim.mode.qam = QAM_64;
      victim.mode.cdm_no_data = 2'd2;
      victim.masks.dmrs_sym_mask = 14'b00_1000_0000_0100;
      tb.fw.pxo_slot(victim, seq_victim);
      after = desc_default(104, 8'h32);
      after.alloc.rb_count = 9'd8;
      tb.fw.pxo_slot(after, seq_after);

      // The victim keeps its LLR count and RE count, and only its status says OVERRUN
      tb.expect_overrun(victim, seq_victim);
      tb.expect_ok(after, seq_after, 1'b0);
      $display("overrun: slot 100 expects %0d LLRs with status OVERRUN", desc_llr_count(victim));

      // Hold the sink for more than two slots, so that every symbol of slot 100 is overwritten
      // whether the buffer keeps one slot or two
      tb.fw.pxo_enable();
      tb.wait_slot_point(3, 2, 0);
      tb.check_eq(tb.sink.beats_total, 0, "beats accepted while the sink was held");
      tb.check(tb.sink.beat_waiting(), "no LLR beat offered to the held sink");
      tb.check_eq(tb.mem.bursts.size(), 0, "records written while slot 100 was held");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_REB_OVERRUN], "IRQ_STATUS.REB_OVERRUN not set by the overwrite");
      $display("overrun: slot 100 overwritten, releasing the sink");
      tb.sink.mode = SINK_READY;

      // The victim drains with its full count, then slot 104 completes with status OK
      tb.wait_slot_point(5, 0, 0);
      tb.wait_all(64'd4 * 23040, "the overrun slot and the slot after it");
      tb.apb.read(REG_OVERRUN_CNT, value);
      tb.check_eq(value, 1, "OVERRUN_CNT after one overrun slot");
      tb.pass();
    end
  end

endmodule
