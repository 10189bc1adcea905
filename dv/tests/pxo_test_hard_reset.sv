// Hardware reset in mid-slot with the sink stalled and a record burst open

module pxo_test_hard_reset
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int RST_SYNC_STAGES_TB = 2;

  bit          watching;
  int unsigned idle_checks;

  // Check the idle port states at every falling edge until the logic leaves reset
  task automatic watch_idle();
    idle_checks = 0;
    watching = 1'b1;
    while (watching) begin
      @(negedge tb.clk);
      if (!tb.rst_n || tb.clk_rst.since_release() < 2) begin
        string busy;
        busy = tb.ports_busy();
        if (busy != "") begin
          tb.fail({"ports not idle in reset:", busy});
        end
        idle_checks++;
      end else begin
        watching = 1'b0;
      end
    end
  endtask

  // Pulse rst_n at a seeded point of a cycle, with one APB access waiting through it
  task automatic reset_with_access(input bit write, input logic [11:0] addr,
                                   input logic [31:0] wdata, output logic [31:0] rdata,
                                   output bit err, input int unsigned offset_ps);
    longint edges_after;
    fork
      tb.clk_rst.pulse(offset_ps, 6);
      begin
        @(negedge tb.rst_n);
        watch_idle();
      end
      begin
        @(negedge tb.rst_n);
        repeat (2) @(posedge tb.clk);
        @(negedge tb.clk);
        tb.apb.issue(write, addr, wdata, 4'hF, rdata, err);
        edges_after = tb.clk_rst.since_release();
      end
    join
    tb.check(idle_checks >= 6, $sformatf("only %0d idle checks in reset", idle_checks));
    tb.check_eq(edges_after, RST_SYNC_STAGES_TB + 1,
                "rising edges from the release to the end of the waiting access");
  endtask

  task automatic check_reset_values();
    tb.apb.read_check(REG_CTRL, 32'h0, '1, "CTRL after reset");
    tb.apb.read_check(REG_STATUS, 32'h0, '1, "STATUS after reset");
    tb.apb.read_check(REG_IRQ_STATUS, 32'h0, '1, "IRQ_STATUS after reset");
    tb.apb.read_check(REG_CARRIER, 32'h0111_0003, '1, "CARRIER after reset");
    tb.apb.read_check(REG_TIMING, 32'h0, '1, "TIMING after reset");
    tb.apb.read_check(REG_INGRESS, 32'h1000_0001, '1, "INGRESS after reset");
    tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after reset");
    tb.apb.read_check(REG_ABS_SLOT, 32'h0, '1, "ABS_SLOT after reset");
    tb.apb.read_check(REG_NOISE_FLOOR, 32'h10, '1, "NOISE_FLOOR after reset");
    tb.apb.read_check(REG_LLR_SCALE, 32'h100, '1, "LLR_SCALE after reset");
    for (int n = 0; n < N_ANT; n++) begin
      tb.apb.read_check(REG_DROP_COUNT0 + 12'(4 * n), 32'h0, '1, "DROP_COUNT after reset");
    end
    for (int k = 0; k < DESC_WORDS; k++) begin
      tb.apb.read_check(REG_DESC_DATA0 + 12'(4 * k), 32'h0, '1, "DESC_DATA after reset");
    end
    tb.apb.read_check(REG_QUEUE_STATUS, 32'h0, '1, "QUEUE_STATUS after reset");
    tb.apb.read_check(REG_RING_BASE, 32'h0, '1, "RING_BASE after reset");
    tb.apb.read_check(REG_RING_SIZE, 32'h0, '1, "RING_SIZE after reset");
    tb.apb.read_check(REG_RING_WPTR, 32'h0, '1, "RING_WPTR after reset");
    tb.apb.read_check(REG_RING_RPTR, 32'h0, '1, "RING_RPTR after reset");
    tb.apb.read_check(REG_AXI_ERR_ADDR, 32'h0, '1, "AXI_ERR_ADDR after reset");
    tb.apb.read_check(REG_AXI_ERR_CNT, 32'h0, '1, "AXI_ERR_CNT after reset");
    tb.apb.read_check(REG_LATE_CNT, 32'h0, '1, "LATE_CNT after reset");
    tb.apb.read_check(REG_OVERRUN_CNT, 32'h0, '1, "OVERRUN_CNT after reset");
  endtask

  initial begin
    if (tb.test_is("top_hard_reset")) begin
      logic [31:0] rdata;
      bit          err;
      int unsigned state;
      longint      accepted_before;
      slot_desc_t  next_desc;
      int unsigned seq;

      tb.dog.set_limit(64'd12 * 23040);
      state = tb.test_seed();
      scene.mid_slot_held(64'd2 * 23040, 1'b1);
      tb.apb.read_check(REG_LATE_CNT, 32'd1, '1, "LATE_CNT before the reset");

      // Reset with an ID read waiting, then push at once with the cleared staging words
      accepted_before = tb.ant.total[0];
      reset_with_access(1'b0, REG_ID, '0, rdata, err, rand_below(state, CLK_PERIOD_PS - 1) + 1);
      tb.check(!err && rdata == PXO_ID, $sformatf("ID read across reset: %08h err %0d", rdata,
                                                  err));
      tb.apb.write_err(REG_DESC_PUSH, 32'h1);
      tb.check(tb.sink.slots.size() == 1 && tb.sink.slots[0].hard_cut,
               "open LLR slot not cut by the reset");
      check_reset_values();
      tb.check_eq(tb.mem.bursts.size(), 0, "record bursts completed across the reset");
      $display("hard_reset: ports idle in reset, registers at reset values");

      // A second reset with a register write waiting across it
      reset_with_access(1'b1, REG_IRQ_ENABLE, 32'h55, rdata, err,
                        rand_below(state, CLK_PERIOD_PS - 1) + 1);
      tb.check(!err, "IRQ_ENABLE write across reset refused");
      tb.apb.read_check(REG_IRQ_ENABLE, 32'h55, '1, "IRQ_ENABLE written in the first cycle");
      tb.check(tb.ant.total[0] > accepted_before, "sample port never accepted after reset");

      // A third reset with a push waiting across it, refused for the cleared staging words
      reset_with_access(1'b1, REG_DESC_PUSH, 32'h1, rdata, err,
                        rand_below(state, CLK_PERIOD_PS - 1) + 1);
      tb.check(err, "push of cleared staging words in the first cycle after reset accepted");
      tb.apb.read_check(REG_QUEUE_STATUS, 32'h0, '1, "QUEUE_STATUS after the refused push");

      // A full slot runs after the reset, with sequence numbers from zero
      tb.mem.w_stall_beat = -1;
      tb.sink.release_stall();
      tb.ant.stop();
      tb.fw.staged_valid = 1'b0;
      tb.setup_basic(0, 24, 200);
      next_desc = desc_default(200, 8'h21);
      tb.fw.pxo_slot(next_desc, seq);
      tb.check_eq(seq, 0, "push sequence number after reset");
      tb.expect_ok(next_desc, seq, 1'b0);
      tb.fw.pxo_enable();
      tb.wait_all(64'd3 * 23040, "the slot after the reset");
      tb.pass();
    end
  end

endmodule
