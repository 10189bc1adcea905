// Records wait while the completion ring is full

module pxo_test_ring_full
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  task automatic expect_ring(input int unsigned bursts, input int unsigned wptr,
                             input int unsigned fifo, input string when);
    int unsigned queue;
    int unsigned inflight;
    int unsigned comp;
    tb.run_cycles(600);
    tb.check_eq(tb.mem.bursts.size(), bursts, {"records written ", when});
    tb.apb.read_check(REG_RING_WPTR, 32'(wptr), '1, {"RING_WPTR ", when});
    tb.fw.read_status(queue, inflight, comp);
    tb.check_eq(comp, fifo, {"STATUS.COMP_FIFO_COUNT ", when});
  endtask

  initial begin
    if (tb.test_is("top_ring_full")) begin
      slot_desc_t  d;
      int unsigned seq;

      tb.dog.set_limit(64'd12 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.fw.pxo_ring(32'h2000_0400, 4);

      // Eight LATE records into a ring that holds three
      for (int i = 0; i < 8; i++) begin
        d = desc_default(90 + i, i + 1);
        tb.fw.pxo_slot(d, seq);
        tb.expect_late(d, seq);
      end
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 1, 0);
      expect_ring(3, 3, 5, "with the ring full");

      tb.apb.write(REG_RING_RPTR, 32'd2);
      expect_ring(5, 1, 3, "after RING_RPTR moved to 2");
      tb.apb.write(REG_RING_RPTR, 32'd1);
      expect_ring(8, 0, 0, "after RING_RPTR moved to 1");

      // A slot's record waits for ring space too
      d = desc_default(101, 9);
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b0);
      tb.wait_slot_point(3, 0, 0);
      expect_ring(8, 0, 1, "with a slot record waiting");
      tb.apb.write(REG_RING_RPTR, 32'd0);
      tb.wait_all(64'd2 * 23040, "the waiting slot record");
      tb.apb.read_check(REG_RING_WPTR, 32'd1, '1, "RING_WPTR after the slot record");
      tb.pass();
    end
  end

endmodule
