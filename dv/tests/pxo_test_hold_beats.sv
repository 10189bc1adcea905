// Beats held under a stalled sink

module pxo_test_hold_beats
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned HELD_BEATS = 34;

  // Equalizer reads of the buffer while the sink is held
  bit          counting;
  int unsigned reads;

  always @(posedge tb.clk) begin
    if (counting && tb.dut.eq_reb_rd_valid && tb.dut.reb_eq_rd_ready) begin
      reads++;
    end
  end

  // Beats of the hold by the interface rule: a descriptor read to its end fills whole beats and
  // at least one, and the descriptor being read fills its complete beats only
  function automatic int unsigned hold_beats(input slot_desc_t descs[3], input int unsigned total);
    int unsigned left;
    int unsigned beats;
    int unsigned llrs;
    left  = total;
    beats = 0;
    foreach (descs[i]) begin
      llrs = desc_llr_count(descs[i]);
      if (left >= desc_re_count(descs[i])) begin
        beats += (llrs == 0) ? 1 : (llrs + 15) / 16;
        left -= desc_re_count(descs[i]);
      end else begin
        beats += left * (llrs / desc_re_count(descs[i])) / 16;
        left = 0;
      end
    end
    return beats;
  endfunction

  initial begin
    if (tb.test_is("top_hold_beats")) begin
      slot_desc_t              descs      [3];
      int unsigned             seqs       [3];
      int unsigned             reads_mid;
      int unsigned             held;
      logic        [     31:0] value;
      logic        [IRQ_W-1:0] irq_status;

      tb.dog.set_limit(64'd14 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.sink.mode = SINK_HOLD;

      // Two descriptors of nine beats (72 REs of QPSK) and one of 69 beats in slot 100
      for (int i = 0; i < 2; i++) begin
        descs[i] = desc_default(100, 8'h41 + i);
        descs[i].alloc.rb_start = 9'(2 * i);
        descs[i].alloc.rb_count = 9'd2;
        descs[i].mode.sym_count = 4'd4;
        descs[i].mode.cdm_no_data = 2'd2;
      end
      descs[2] = desc_default(100, 8'h43);
      descs[2].alloc.rb_start = 9'd4;
      foreach (descs[i]) begin
        $display("hold_beats: descriptor %0d tag 0x%02h, %0d REs, %0d LLRs", i, descs[i].slot.tag,
                 desc_re_count(descs[i]), desc_llr_count(descs[i]));
        tb.fw.pxo_slot(descs[i], seqs[i]);
      end

      // The first two fit in the held beats and read every RE, the third stops inside them
      tb.expect_ok(descs[0], seqs[0], 1'b0);
      tb.expect_ok(descs[1], seqs[1], 1'b0);
      tb.expect_overrun(descs[2], seqs[2]);

      // Count the reads from the enable until the slot's symbols have all been written twice
      // over a symbol time, so that the count has settled
      counting = 1'b1;
      reads = 0;
      tb.fw.pxo_enable();
      tb.wait_slot_point(1, 4, 0);
      reads_mid = reads;
      tb.wait_slot_point(1, 12, 0);
      tb.check_eq(tb.sink.beats_total, 0, "beats accepted while the sink was held");
      tb.check_eq(reads, reads_mid, "equalizer reads between symbols 4 and 12 of the next slot");
      held = hold_beats(descs, reads);
      $display("hold_beats: %0d REs read under the held sink, %0d beats held", reads, held);
      tb.check_eq(held, HELD_BEATS, "beats the block holds while the sink is stalled");
      counting = 1'b0;

      // Hold past the overwrite of slot 100 by slot 102, then drain
      tb.wait_slot_point(3, 2, 0);
      tb.check_eq(tb.mem.bursts.size(), 0, "records written while the sink was held");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_REB_OVERRUN], "IRQ_STATUS.REB_OVERRUN not set by the overwrite");
      $display("hold_beats: slot 100 overwritten, releasing the sink");
      tb.sink.mode = SINK_READY;
      tb.wait_all(64'd4 * 23040, "the three descriptors of slot 100");
      tb.apb.read(REG_OVERRUN_CNT, value);
      tb.check_eq(value, 1, "OVERRUN_CNT after the hold");
      tb.pass();
    end
  end

endmodule
