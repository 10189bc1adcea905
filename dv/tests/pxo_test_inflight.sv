// No free in-flight entry

module pxo_test_inflight
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  initial begin
    if (tb.test_is("top_inflight")) begin
      slot_desc_t  d;
      int unsigned seq;
      int unsigned queue;
      int unsigned inflight;
      int unsigned comp;
      int unsigned overruns;
      logic [31:0] value;
      logic [IRQ_W-1:0] irq_status;

      tb.dog.set_limit(64'(INFLIGHT_DEPTH + 16) * 23040);
      tb.setup_basic(0, 24, 100);
      tb.sink.mode = SINK_HOLD;

      // Every entry is taken by a slot while the sink holds every beat
      for (int i = 0; i < INFLIGHT_DEPTH; i++) begin
        d = desc_default(100 + i, i + 1);
        d.alloc.rb_count = 9'd2;
        tb.fw.pxo_slot(d, seq);
        tb.expect_ok(d, seq, 1'b1);
      end
      for (int i = 0; i < 2; i++) begin
        d = desc_default(100 + INFLIGHT_DEPTH, INFLIGHT_DEPTH + 1 + i);
        d.alloc.rb_count = 9'd2;
        tb.fw.pxo_slot(d, seq);
        tb.expect_late(d, seq);
      end
      tb.fw.pxo_enable();

      tb.wait_slot_point(INFLIGHT_DEPTH, 7, 0);
      tb.fw.read_status(queue, inflight, comp);
      tb.check_eq(inflight, INFLIGHT_DEPTH, "STATUS.INFLIGHT_COUNT with the sink held");
      tb.check_eq(queue, 0, "STATUS.QUEUE_COUNT after the last slot started");
      tb.check_eq(comp, 0, "STATUS.COMP_FIFO_COUNT before any slot finished");
      tb.apb.read_check(REG_LATE_CNT, 32'd2, '1, "LATE_CNT with no free entry");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_LATE], "IRQ_STATUS.LATE not set");
      tb.check_eq(tb.mem.bursts.size(), 0, "records written before the first slot finished");

      // Release the sink: the held slots finish with their LLR counts, then the LATE records
      tb.sink.mode = SINK_READY;
      tb.wait_all(64'(INFLIGHT_DEPTH) * 23040, "the held slots and the LATE records");
      overruns = 0;
      foreach (tb.mem.bursts[i]) begin
        comp_rec_t rec;
        rec = rec_from_words(tb.mem.bursts[i].words);
        tb.check(rec.status == ST_OK || rec.status == ST_OVERRUN || i >= INFLIGHT_DEPTH,
                 $sformatf("record %0d status %s", i, status_name(rec.status)));
        if (rec.status == ST_OVERRUN) begin
          overruns++;
        end
      end
      tb.apb.read(REG_OVERRUN_CNT, value);
      tb.check_eq(value, overruns, "OVERRUN_CNT against OVERRUN records");
      tb.fw.irq_status(irq_status);
      tb.check_eq(irq_status[IRQ_REB_OVERRUN], overruns != 0, "IRQ_STATUS.REB_OVERRUN");
      $display("inflight: %0d of the %0d held slots completed with OVERRUN", overruns, INFLIGHT_DEPTH);
      tb.pass();
    end
  end

endmodule
