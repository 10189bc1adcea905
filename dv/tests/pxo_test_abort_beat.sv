// Soft reset against the LLR port: the first beat held, and a stalling sink

module pxo_test_abort_beat
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned CUT_TAG = 8'h21;
  localparam int unsigned SLOT = 100;

  // Beats of the cut slot seen on the port, and the state when ctl_eq_abort rises
  bit          watching;
  bit          abort_seen;
  int unsigned port_beats;
  int unsigned expected_beats;
  bit          skid_at_abort;
  bit          skid_valid;

  always @(posedge tb.clk) begin
    if (watching) begin
      if (tb.m_axis_llr_tvalid && tb.m_axis_llr_tready) begin
        port_beats++;
      end
      if (tb.dut.ctl_eq_abort && !abort_seen) begin
        abort_seen = 1'b1;
        expected_beats = port_beats + ((tb.m_axis_llr_tvalid && !tb.m_axis_llr_tready) ? 1 : 0);
`ifdef PXO_GATE_NETLIST_eq
        // Show the skid as empty, because the netlist of pxo_eq has no skid register to read
        skid_valid = 1'b0;
`else
        skid_valid = tb.dut.u_eq.u_out.skid_valid_q;
`endif
        skid_at_abort = skid_valid && tb.m_axis_llr_tvalid && tb.m_axis_llr_tready;
        $display("abort: ctl_eq_abort rises after %0d beats, port valid %0d ready %0d, skid %0d",
                 port_beats, tb.m_axis_llr_tvalid, tb.m_axis_llr_tready, skid_valid);
      end
    end
  end

  // One slot of a large descriptor for the slot after enable
  task automatic start_slot(input int unsigned layers, input qam_e qam);
    slot_desc_t  desc;
    int unsigned seq;
    tb.setup_basic(0, 24, SLOT);
    desc = desc_default(SLOT, CUT_TAG);
    desc.alloc.rb_count = 9'd24;
    desc.mode.layers = 3'(layers);
    desc.mode.qam = qam;
    desc.mode.cdm_no_data = 2'd2;
    desc.dmrs.port = {4'd3, 4'd2, 4'd1, 4'd0};
    tb.fw.pxo_slot(desc, seq);
    tb.sb.expect_slot(CUT_TAG, SLOT, desc_llr_count(desc), 1'b1);
  endtask

  // Expect the cut slot with the given data beats, then the abort beat with the slot's tag
  task automatic check_cut(input int unsigned data_beats);
    llr_slot_t cut;
    tb.check(tb.sink.slots.size() == 1, $sformatf(
             "%0d LLR slots closed, expected 1", tb.sink.slots.size()));
    cut = tb.sink.slots[0];
    tb.check(cut.tag == CUT_TAG && cut.aborted && !cut.hard_cut, $sformatf(
             "cut slot tag 0x%02h aborted %0d, expected tag 0x%02h aborted",
             cut.tag,
             cut.aborted,
             CUT_TAG
             ));
    tb.check_eq(cut.beats, data_beats + 1, "beats of the cut slot, the abort beat included");
    tb.check_eq(cut.llr_count, data_beats * LLR_PER_BEAT, "LLRs of the cut slot");
  endtask

  initial begin
    // The first beat of the slot waits on the port when the soft reset starts
    if (tb.test_is("top_abort_first_beat")) begin
      longint waited;
      tb.dog.set_limit(64'd12 * 23040);
      start_slot(2, QAM_16);
      tb.sink.stall_after_beats(0);
      tb.fw.pxo_enable();
      waited = 0;
      while (!tb.sink.beat_waiting()) begin
        @(posedge tb.clk);
        waited++;
        if (waited > 64'd2 * 23040) begin
          tb.fail("first LLR beat not offered");
        end
      end
      $display("abort: first beat of tag 0x%02h held after %0d cycles", CUT_TAG, waited);

      tb.fw.pxo_soft_reset_start();
      tb.run_cycles(200);
      tb.check(tb.sink.beat_waiting(), "held first beat dropped during the soft reset");
      tb.check_eq(tb.sink.beats_total, 0, "beats taken while the sink stalls");
      tb.sink.release_stall();
      tb.run_cycles(200);
      check_cut(1);
      tb.fw.pxo_soft_reset_wait(1000);
      tb.pass();
    end

    // The sink takes every second cycle, so the output's skid register is full whenever the
    // sink is ready. +delay shifts the soft reset by cycles against that pattern.
    if (tb.test_is("top_abort_stalling")) begin
      int unsigned delay;
      longint      waited;
      if (!$value$plusargs("delay=%d", delay)) begin
        delay = 0;
      end
      tb.dog.set_limit(64'd12 * 23040);
      start_slot(4, QAM_256);
      tb.sink.set_periodic(1, 1);
      port_beats = 0;
      abort_seen = 1'b0;
      watching   = 1'b1;
      tb.fw.pxo_enable();
      waited = 0;
      while (port_beats < 40) begin
        @(posedge tb.clk);
        waited++;
        if (waited > 64'd3 * 23040) begin
          tb.fail($sformatf("only %0d LLR beats in %0d cycles", port_beats, waited));
        end
      end
      repeat (delay) @(posedge tb.clk);

      tb.fw.pxo_soft_reset_start();
      tb.run_cycles(300);
      tb.check(abort_seen, "ctl_eq_abort never rose");
      $display("abort: %0d data beats expected, skid full and taken at the rise %0d",
               expected_beats, skid_at_abort);
      check_cut(expected_beats);
      tb.fw.pxo_soft_reset_wait(1000);
      tb.pass();
    end
  end

endmodule
