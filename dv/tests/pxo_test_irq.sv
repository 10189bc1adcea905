// Interrupt status, enables and the irq pin

module pxo_test_irq
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam longint SKEW_DEPTH = 16;

  bit irq_must_stay_low;

`ifdef PXO_TB_UNIT_MON
  // Count the discard pulses of the ingress for the progress report
  int unsigned drop_pulses[N_ANT];
  longint      first_drop;
  longint      last_drop;
  initial begin
    foreach (drop_pulses[n]) drop_pulses[n] = 0;
    first_drop = -1;
    last_drop = -1;
  end
  // Note the held port's lead in accepted samples at the first discard, sampled between edges
  longint lead_now;
  longint lead_at_first_drop;
  longint first_lead_16;
  longint first_lead_17;
  initial begin
    lead_at_first_drop = -1;
    first_lead_16 = -1;
    first_lead_17 = -1;
  end
  always @(negedge tb.clk) begin
    lead_now = 0;
    for (int n = 0; n < N_ANT; n++) begin
      if (tb.ant.sent[n] - tb.ant.sent[2] > lead_now) begin
        lead_now = tb.ant.sent[n] - tb.ant.sent[2];
      end
    end
    if (lead_now >= 16 && first_lead_16 < 0) begin
      first_lead_16 = tb.apb.cycle;
    end
    if (lead_now >= 17 && first_lead_17 < 0) begin
      first_lead_17 = tb.apb.cycle;
    end
    if (tb.dut.ingress_ctl_drop != '0 && lead_at_first_drop < 0) begin
      lead_at_first_drop = lead_now;
    end
  end

  always @(posedge tb.clk) begin
    if (tb.dut.ingress_ctl_drop != '0) begin
      for (int n = 0; n < N_ANT; n++) begin
        drop_pulses[n] <= drop_pulses[n] + 32'(tb.dut.ingress_ctl_drop[n]);
      end
      if (first_drop < 0) begin
        first_drop <= tb.apb.cycle;
      end
      last_drop <= tb.apb.cycle;
    end
  end
`endif

  // Fail if irq rises while every enable is clear
  always @(negedge tb.clk) begin
    if (irq_must_stay_low && tb.irq !== 1'b0) begin
      tb.fail("irq high while IRQ_ENABLE is zero");
    end
  end

  // Each set bit drives irq alone when enabled, and W1C clears it
  task automatic sweep_bits(input logic [IRQ_W-1:0] expected);
    logic [IRQ_W-1:0] status;
    tb.fw.irq_status(status);
    tb.check(status == expected, $sformatf("IRQ_STATUS %02h, expected %02h", status, expected));
    for (int b = 0; b < IRQ_W; b++) begin
      tb.fw.irq_enable(IRQ_W'(1) << b);
      @(negedge tb.clk);
      tb.check(tb.irq == expected[b], $sformatf("irq %0d with only bit %0d enabled", tb.irq, b));
    end
    for (int b = 0; b < IRQ_W; b++) begin
      if (expected[b]) begin
        tb.fw.irq_enable(IRQ_W'(1) << b);
        tb.fw.irq_clear(~expected);
        tb.fw.irq_status(status);
        tb.check(status[b], $sformatf("bit %0d cleared by W1C of the clear bits", b));
        tb.fw.irq_clear(IRQ_W'(1) << b);
        tb.fw.irq_status(status);
        tb.check(!status[b], $sformatf("bit %0d not cleared by its W1C", b));
        @(negedge tb.clk);
        tb.check(tb.irq == 1'b0, $sformatf("irq high after bit %0d was cleared", b));
      end
    end
    tb.fw.irq_enable('0);
  endtask

  initial begin
    if (tb.test_is("top_irq")) begin
      slot_desc_t  d;
      int unsigned seq;
      logic [31:0] drops[N_ANT];
      longint      lead;

      tb.dog.set_limit(64'd14 * 23040);
      irq_must_stay_low = 1'b0;
      tb.setup_basic(0, 24, 100);
      tb.mem.resp_map[0] = RESP_SLVERR;
      irq_must_stay_low = 1'b1;

      // LATE, COMPLETION and AXI_ERROR with every enable clear
      d = desc_default(99, 1);
      tb.fw.pxo_slot(d, seq);
      tb.expect_late(d, seq);
      d = desc_default(100, 2);
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b0);
      tb.fw.pxo_enable();
      tb.wait_all(64'd3 * 23040, "a LATE record with an error response and a slot record");
      irq_must_stay_low = 1'b0;
      sweep_bits(8'h19);

      // INPUT_OVERFLOW: hold one port well past the skew depth while a slot is in flight
      d = desc_default(103, 3);
      d.alloc.rb_count = 9'd24;
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b1);
      tb.wait_slot_point(3, 4, 0);
      $display("irq: samples accepted per port before the hold: %0d %0d %0d %0d",
               tb.ant.sent[0], tb.ant.sent[1], tb.ant.sent[2], tb.ant.sent[3]);
      tb.ant.hold(2, 40);
      tb.run_cycles(400);
      $display("irq: samples accepted per port after the catch-up: %0d %0d %0d %0d",
               tb.ant.sent[0], tb.ant.sent[1], tb.ant.sent[2], tb.ant.sent[3]);
`ifdef PXO_TB_UNIT_MON
      $display("irq: drop pulses per port %0d %0d %0d %0d, from cycle %0d to %0d", drop_pulses[0],
               drop_pulses[1], drop_pulses[2], drop_pulses[3], first_drop, last_drop);
      $display("irq: lead of 16 from cycle %0d, of 17 from cycle %0d, %0d at the first discard",
               first_lead_16, first_lead_17, lead_at_first_drop);
`endif
      for (int n = 0; n < N_ANT; n++) begin
        tb.apb.read(REG_DROP_COUNT0 + 12'(4 * n), drops[n]);
      end

      // The page's rule decides each accepted sample, so the count depends on the cycles in
      // which the ports' handshakes fall and not on the largest lead alone
      lead = tb.ant.hold_lag[2];
      tb.check(lead > SKEW_DEPTH, $sformatf("the other ports ran only %0d samples ahead", lead));
      tb.check(tb.ant.skew_drops[0] > 0, "the hold discards no sample by the skew rule");
      for (int n = 0; n < N_ANT; n++) begin
        tb.check_eq(drops[n], tb.ant.skew_drops[n],
                    $sformatf("DROP_COUNT%0d with the other ports at most %0d samples ahead", n,
                              lead));
      end
      $display("irq: %0d samples ahead of the held port, %0d discarded on each other port",
               lead, drops[0]);
      tb.wait_all(64'd3 * 23040, "the slot with discarded vectors");
      begin
        comp_rec_t rec;
        rec = rec_from_words(tb.mem.bursts[tb.mem.bursts.size()-1].words);
        tb.check(rec.status == ST_INPUT_ERROR || rec.status == ST_OVERRUN,
                 $sformatf("status %s of the slot with discarded vectors",
                           status_name(rec.status)));
      end
      sweep_bits(8'h03);

      // DROP_COUNT clears when the datapath is enabled again
      tb.fw.pxo_disable();
      tb.fw.pxo_enable();
      tb.apb.read_check(REG_DROP_COUNT0, 32'h0, '1, "DROP_COUNT0 after enable");

      // SOFT_RESET_DONE
      tb.fw.pxo_soft_reset();
      sweep_bits(8'h40);
      tb.pass();
    end
  end

endmodule
