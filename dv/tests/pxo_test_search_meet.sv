// Search requests that meet slots, pushes, slips, a fast sample rate and a disable

module pxo_test_search_meet
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned REAL_PACE = 24;

  task automatic check_idle_window(input string when);
    tb.apb.read_check(REG_SRCH_STATUS, 32'h0, '1, {"SRCH_STATUS ", when});
    tb.apb.read_check(REG_SRCH_CTRL, SRCH_CTRL_RESET, '1, {"SRCH_CTRL ", when});
  endtask

  task automatic check_zero_results(input search_result_t r, input string when);
    foreach (r.window[k]) begin
      if (k inside {4, 5, 6, 7, 8, 10, 11}) begin
        tb.check_eq(r.window[k], 0, $sformatf("search word %0d %s", k, when));
      end
    end
  endtask

  initial begin
    if (tb.test_is("top_search_meet")) begin
      slot_desc_t       d;
      int unsigned      seq;
      int unsigned      queue;
      int unsigned      inflight;
      int unsigned      comp;
      int unsigned      polls;
      logic [IRQ_W-1:0] irq_status;
      logic [31:0]      value;
      search_result_t   r;

      tb.dog.set_limit(64'd40 * 23040);
      tb.setup_basic(0, 24, 100);

      // START while the datapath is disabled, and fields out of range
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b1);
      check_idle_window("after a START while disabled");
      tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_001C);
      tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_062C);
      check_idle_window("after writes with BURSTS 1 and PERIOD 6");
      $display("search_meet: START while disabled and bad fields refused");

      // START with descriptors queued
      d = desc_default(100, 1);
      d.alloc.rb_count = 9'd2;
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b0);
      d = desc_default(103, 2);
      d.alloc.rb_count = 9'd2;
      tb.fw.pxo_slot(d, seq);
      tb.expect_ok(d, seq, 1'b0);
      tb.fw.pxo_enable();
      tb.fw.read_status(queue, inflight, comp);
      tb.check(queue != 0, "queue empty just after the enable");
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b1);
      check_idle_window("after a START with descriptors queued");

      // START with the queue empty and a slot in flight
      tb.wait_slot_point(3, 1, 0);
      tb.fw.read_status(queue, inflight, comp);
      tb.check_eq(queue, 0, "STATUS.QUEUE_COUNT after slot 103 started");
      tb.check(inflight != 0, "no slot in flight after slot 103 started");
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b1);
      check_idle_window("after a START with a slot in flight");
      $display("search_meet: START refused with %0d slots in flight", inflight);
      tb.wait_all(64'd4 * 23040, "the two slots");

      // Samples at three clocks a vector are eight times too fast for 512 points
      polls = 0;
      do begin
        tb.fw.read_status(queue, inflight, comp);
        polls++;
        tb.check(polls < 1000, "in-flight table not empty after the records");
      end while (queue != 0 || inflight != 0);
      tb.fw.pxo_search(SRCH_N_ID2_ANY, 5, 2, r);
      tb.check_eq(r.state, SRCH_NOT_FOUND, "SRCH_STATUS.STATE with samples too fast");
      tb.check_eq(r.rate_error, 1, "SRCH_STATUS.RATE_ERROR with samples too fast");
      check_zero_results(r, "after the rate error");
      tb.fw.irq_status(irq_status);
      tb.check(irq_status[IRQ_SEARCH_DONE], "SEARCH_DONE not set after the rate error");
      tb.fw.irq_clear(8'(1 << IRQ_SEARCH_DONE));
      $display("search_meet: rate error ends the search NOT_FOUND with SEARCH_DONE");

      // A push and search writes while a search runs at the real rate
      tb.ant.set_pace(REAL_PACE);
      tb.ant.wait_vectors(tb.ant.accepted_min() + 600);
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b0);
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_002D, '1, "SRCH_CTRL after the start on noise");
      d = desc_default(2000, 3);
      tb.fw.pxo_slot_refused(d, "a search runs");
      tb.fw.queue_count(queue);
      tb.check_eq(queue, 0, "QUEUE_STATUS count after a push during a search");
      tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_0125);
      tb.apb.write_err(REG_SRCH_THR, 32'h0000_0400);
      tb.apb.read_check(REG_SRCH_THR, SRCH_THR_RESET, '1, "SRCH_THR after a write in a search");
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_002D, '1, "SRCH_CTRL after a write in a search");
      tb.apb.write_err(REG_SLIP, 32'h0000_0001);
      tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after a write in a search");
      $display("search_meet: push, SRCH_CTRL, SRCH_THR and SLIP writes refused during the search");

      // Disable in mid-search: ABORTED at once, no SEARCH_DONE, zero results
      tb.ant.wait_vectors(tb.ant.accepted_min() + 2000);
      tb.apb.read(REG_SRCH_STATUS, value);
      tb.check_eq(value[2:0], SRCH_ACQUIRE, "SRCH_STATUS.STATE before the disable");
      tb.apb.write(REG_CTRL, 32'h0);
      tb.fw.pxo_search_read(r);
      tb.ant.stop();
      tb.check_eq(r.state, SRCH_ABORTED, "SRCH_STATUS.STATE after the disable");
      tb.check_eq(r.window[0], 32'h0000_002C, "SRCH_CTRL after the disable");
      check_zero_results(r, "after the disable");
      tb.fw.irq_status(irq_status);
      tb.check(!irq_status[IRQ_SEARCH_DONE], "SEARCH_DONE set by an aborted search");
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b1);
      $display("search_meet: disable aborts the search, START refused while disabled");
      tb.pass();
    end
  end

  // SLIP refused while a search runs, accepted before and after it
  initial begin
    if (tb.test_is("top_search_slip")) begin
      logic [31:0]    value;
      int unsigned    polls;
      search_result_t r;

      tb.dog.set_limit(64'd40 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.ant.set_pace(REAL_PACE);
      tb.fw.pxo_enable();
      tb.ant.wait_vectors(tb.ant.accepted_min() + 600);

      // A slip before the search is taken and applied at a symbol boundary
      tb.apb.write(REG_SLIP, 32'h1);
      polls = 0;
      do begin
        tb.apb.read(REG_SLIP, value);
        polls++;
        tb.check(polls < 1000, "SLIP still pending four symbols after the write");
        repeat (64) @(posedge tb.clk);
      end while (value != 0);
      $display("search_slip: SLIP taken and applied before the search");

      // During the search both directions get pslverr and nothing is pending
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b0);
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_002D, '1, "SRCH_CTRL after the start on noise");
      tb.apb.write_err(REG_SLIP, 32'h1);
      tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after an ADVANCE write during the search");
      tb.ant.wait_vectors(tb.ant.accepted_min() + 1000);
      tb.apb.write_err(REG_SLIP, 32'h2);
      tb.apb.read_check(REG_SLIP, 32'h0, '1, "SLIP after a RETARD write during the search");
      tb.apb.read(REG_SRCH_STATUS, value);
      tb.check_eq(value[2:0], SRCH_ACQUIRE, "SRCH_STATUS.STATE after the refused SLIP writes");
      $display("search_slip: ADVANCE and RETARD refused while the search runs");

      // After the search ends, SLIP is taken again
      tb.apb.write(REG_CTRL, 32'h0);
      tb.fw.pxo_search_read(r);
      tb.check_eq(r.state, SRCH_ABORTED, "SRCH_STATUS.STATE after the disable");
      tb.fw.pxo_enable();
      tb.apb.write(REG_SLIP, 32'h2);
      tb.ant.stop();
      $display("search_slip: SLIP taken again after the search");
      tb.pass();
    end
  end

endmodule
