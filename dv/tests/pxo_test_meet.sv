// Register writes that meet hardware events in one cycle

module pxo_test_meet
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam longint SLOT_CLOCKS = 23040;

  // Falling edges since time zero, and the falling edges that saw slot start pulses
  longint edges;
  longint starts[$];

  initial edges = 0;

  // Count in order inside this block, the tasks read the count one picosecond later
  always @(negedge tb.clk) begin
    edges = edges + 1;
`ifdef PXO_TB_UNIT_MON
    if (tb.dut.fram_ctl_slot_start) begin
      starts.push_back(edges);
    end
`endif
  end

  // ABS_SLOT written in the cycle a slot starts, and one cycle before
  task automatic abs_slot_meets_start();
    longint first;
    longint target;
    bit     err;
    tb.wait_slot_point(1, 1, 0);
    tb.check(starts.size() >= 2, $sformatf("%0d slot start pulses seen", starts.size()));
    tb.check_eq(starts[1] - starts[0], SLOT_CLOCKS, "clocks between slot starts");
    first = starts[0];

    // Same cycle: the slot takes the old number, the written one is for the slot after
    target = first + 2 * SLOT_CLOCKS;
    tb.apb.write_at(target, REG_ABS_SLOT, 32'd500, err);
    tb.check(!err, "ABS_SLOT write refused");
    tb.run_cycles(50);
    tb.check_eq(starts[2], target, "falling edge of the third slot start");
    tb.expect_abs_slot(102, "for the slot that started in the cycle of the write");
    tb.wait_slot_point(3, 1, 0);
    tb.expect_abs_slot(500, "for the slot after the write");

    // One cycle before: the starting slot takes the written number
    target = first + 4 * SLOT_CLOCKS;
    tb.apb.write_at(target - 1, REG_ABS_SLOT, 32'd700, err);
    tb.run_cycles(50);
    tb.check_eq(starts[4], target, "falling edge of the fifth slot start");
    tb.expect_abs_slot(700, "for the slot that started the cycle after the write");
    $display("meet: ABS_SLOT writes in and before the cycle of a slot start behave as specified");
  endtask

  // W1C of COMPLETION in the cycle its write response is accepted keeps the bit
  task automatic w1c_meets_event(input bit same_cycle);
    slot_desc_t       d;
    int unsigned      seq;
    bit               err;
    logic [IRQ_W-1:0] status;
    logic [31:0]      rdata;
    int unsigned      responses;
    d = desc_default(0, same_cycle ? 8'h31 : 8'h32);
    tb.mem.hold_b = 1'b1;
    responses = tb.mem.b_count;
    tb.fw.pxo_slot(d, seq);
    tb.expect_late(d, seq);
    tb.dog.arm(64'd2 * SLOT_CLOCKS, "a record burst waiting for its response");
    while (!(tb.m_axi_bready && tb.mem.b_busy)) begin
      @(negedge tb.clk);
    end
    tb.dog.disarm();
    tb.fw.irq_clear(8'h01);
    tb.fw.irq_status(status);
    tb.check(!status[IRQ_COMPLETION], "COMPLETION set before the response");

    // Accept the response in the W1C's access phase, or in its setup phase, releasing it at
    // the falling edge before the cycle it is to be valid in
    @(negedge tb.clk);
    if (!same_cycle) begin
      tb.mem.hold_b = 1'b0;
      @(negedge tb.clk);
    end
    tb.mem.hold_b = 1'b0;
    tb.apb.issue(1'b1, REG_IRQ_STATUS, 32'h1, 4'hF, rdata, err);
    tb.check(!err, "IRQ_STATUS write refused");
    tb.fw.irq_status(status);
    tb.check_eq(tb.mem.b_count, responses + 1, "responses accepted");
    if (same_cycle) begin
      tb.check(status[IRQ_COMPLETION], "COMPLETION cleared by a W1C in the cycle of its event");
    end else begin
      tb.check(!status[IRQ_COMPLETION], "COMPLETION kept by a W1C in the cycle after its event");
    end
    $display("meet: W1C %s the response cycle %s COMPLETION", same_cycle ? "in" : "after",
             same_cycle ? "keeps" : "clears");
  endtask

  initial begin
    if (tb.test_is("top_meet")) begin
`ifndef PXO_TB_UNIT_MON
      tb.fail("this test needs the slot start pulse of the internal interface monitors");
`endif
      tb.dog.set_limit(64'd12 * SLOT_CLOCKS);
      tb.setup_basic(0, 24, 100);
      tb.fw.pxo_enable();
      w1c_meets_event(1'b1);
      w1c_meets_event(1'b0);
      abs_slot_meets_start();
      tb.wait_all(64'd2 * SLOT_CLOCKS, "the LATE records");
      tb.pass();
    end
  end

endmodule
