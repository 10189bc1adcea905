// Search requests that meet slots, pushes, slips, a fast sample rate and a disable

module pxo_test_search_meet
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned REAL_PACE = 24;

  // SRCH_CTRL of the search that ends, and of the START written at its end (three bursts)
  localparam logic [31:0] CtrlFirst = 32'h0000_402D;
  localparam logic [31:0] CtrlSecond = 32'h0000_003D;

  // SSB centre of the search cases, inside the 24-RB carrier as a search start needs
  localparam int unsigned SSB_CENTER = 150;

  // Configure the carrier of every case, with its SSB inside it
  task automatic setup_search();
    tb.setup_basic(0, 24, 100);
    tb.apb.write(REG_SSB_CENTER, 32'(SSB_CENTER));
  endtask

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
      setup_search();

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
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_402D, '1, "SRCH_CTRL after the start on noise");
      d = desc_default(2000, 3);
      tb.fw.pxo_slot_refused(d, "a search runs");
      tb.fw.queue_count(queue);
      tb.check_eq(queue, 0, "QUEUE_STATUS count after a push during a search");
      tb.apb.write_err(REG_SRCH_CTRL, 32'h0000_0125);
      tb.apb.write_err(REG_SRCH_THR, 32'h0000_0400);
      tb.apb.read_check(REG_SRCH_THR, SRCH_THR_RESET, '1, "SRCH_THR after a write in a search");
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_402D, '1, "SRCH_CTRL after a write in a search");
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
      tb.check_eq(r.window[0], 32'h0000_402C, "SRCH_CTRL after the disable");
      check_zero_results(r, "after the disable");
      tb.fw.irq_status(irq_status);
      tb.check(!irq_status[IRQ_SEARCH_DONE], "SEARCH_DONE set by an aborted search");
      tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b1);
      $display("search_meet: disable aborts the search, START refused while disabled");
      tb.pass();
    end
  end

  // Falling edge at which irq is first seen high
  task automatic wait_irq(output longint fall);
    fall = -1;
    while (fall < 0) begin
      @(negedge tb.clk);
      #1ps;
      if (tb.irq === 1'b1) begin
        fall = tb.apb.falls;
      end
    end
  endtask

  // One access whose access phase is the cycle of falling edge target, printed, for a look at
  // the cycles around the end (+probe= and +offset= of the second run)
  task automatic access_at(input longint target, input string probe);
    logic [31:0] value;
    bit          err;
    logic [11:0] addr;
    bit          write;
    write = (probe == "start");
    case (probe)
      "start": addr = REG_SRCH_CTRL;
      "ctrl": addr = REG_SRCH_CTRL;
      "status": addr = REG_SRCH_STATUS;
      "irq": addr = REG_IRQ_STATUS;
      default: tb.fail({"unknown +probe=", probe});
    endcase
    while (tb.apb.falls < target - 1) begin
      @(negedge tb.clk);
      #1ps;
    end
    tb.apb.issue(write, addr, CtrlSecond, write ? 4'hF : 4'h0, value, err);
    $display("search_end: probe %s at falling edge %0d: pslverr %0d, data %08h", probe, target,
             err, value);
  endtask

  // Write START with its access phase at one falling edge, while irq is watched, and check
  // the answer and that irq rises at the measured edge
  task automatic start_at_end(input longint measured, input longint target_edge,
                              input bit expect_err, input string when);
    longint fall;
    bit     err;
    string  verdict;
    fork
      begin
        wait_irq(fall);
      end
      begin
        tb.apb.write_at(target_edge, REG_SRCH_CTRL, CtrlSecond, err);
        tb.check_eq(err, expect_err, {"pslverr of a START write ", when});
      end
    join
    tb.check_eq(fall, measured, "falling edge of the irq rise against the first run");
    verdict = "taken";
    if (expect_err) begin
      verdict = "refused";
    end
    $display("search_end: START %s at falling edge %0d, irq high at %0d as in the first run",
             verdict, target_edge, fall);
  endtask

  // Stop the second search by a disable
  task automatic abort_second_search();
    logic [31:0] value;
    tb.apb.write(REG_CTRL, 32'h0);
    tb.apb.read(REG_SRCH_STATUS, value);
    tb.check_eq(value[2:0], SRCH_ABORTED, "SRCH_STATUS.STATE after the disable");
  endtask

  // Search on samples eight times too fast, which ends NOT_FOUND with RATE_ERROR soon after
  // the start
  task automatic start_fast_search();
    tb.dog.set_limit(64'd40 * 23040);
    setup_search();
    tb.fw.irq_enable(8'(1 << IRQ_SEARCH_DONE));
    tb.fw.pxo_enable();
    tb.ant.wait_vectors(600);
    tb.fw.pxo_search_start(SRCH_N_ID2_ANY, 5, 2, 1'b0);
  endtask

  // START around the end of a search. The status leaves RUNNING at the clock edge that ends
  // the search, IRQ_STATUS.SEARCH_DONE is set one cycle later and irq follows the register, so
  // the last cycle of the search is two cycles before irq rises. A first run finds the rise, and
  // a second run, identical up to the end, writes START around it.
  initial begin
    if (tb.test_is("top_search_end")) begin
      string       mode;
      string       probe;
      int          offset;
      string       path;
      int          fd;
      longint      measured;
      longint      fall;
      logic [31:0] value;

      if (!$value$plusargs("probe=%s", probe)) begin
        probe = "";
      end
      if (!$value$plusargs("offset=%d", offset)) begin
        offset = 0;
      end
      if (!$value$plusargs("meet=%s", mode) || !$value$plusargs("end_file=%s", path)) begin
        tb.fail("top_search_end needs +meet= and +end_file=");
      end
      if (mode == "start" || mode == "start_after") begin
        fd = $fopen(path, "r");
        if (fd == 0 || $fscanf(fd, "%d", measured) != 1) begin
          tb.fail({"no falling edge measured in ", path});
        end
        $fclose(fd);
      end else if (mode != "measure") begin
        tb.fail({"unknown +meet=", mode});
      end
      start_fast_search();

      if (mode == "measure") begin
        wait_irq(fall);
        tb.apb.read(REG_SRCH_STATUS, value);
        tb.check_eq(value[2:0], SRCH_NOT_FOUND, "SRCH_STATUS.STATE after irq");
        tb.check_eq(value[8], 1, "SRCH_STATUS.RATE_ERROR after irq");
        fd = $fopen(path, "w");
        if (fd == 0) begin
          tb.fail({"cannot write ", path});
        end
        $fdisplay(fd, "%0d", fall);
        $fclose(fd);
        $display("search_end: irq high at falling edge %0d, the search ended in the cycle before",
                 fall);
      end else if (probe != "") begin
        fork
          begin
            wait_irq(fall);
          end
          begin
            access_at(measured - 1 + offset, probe);
          end
        join
        tb.check_eq(fall, measured, "falling edge of the irq rise against the first run");
      end else if (mode == "start_after") begin
        start_at_end(measured, measured - 1, 1'b0, "in the first cycle after the end");

        // The second search runs, and SEARCH_DONE belongs to the first
        tb.apb.read_check(REG_SRCH_CTRL, CtrlSecond, '1, "SRCH_CTRL after the START");
        tb.apb.read(REG_SRCH_STATUS, value);
        tb.check_eq(value[2:0], SRCH_ACQUIRE, "SRCH_STATUS.STATE after the START");
        tb.apb.read(REG_IRQ_STATUS, value);
        tb.check_eq(value[IRQ_SEARCH_DONE], 1, "IRQ_STATUS.SEARCH_DONE of the first search");
        $display("search_end: the second search runs");
        abort_second_search();
      end else begin
        start_at_end(measured, measured - 2, 1'b1, "in the last cycle of the search");

        // Nothing changed by the refused write
        tb.apb.read(REG_SRCH_STATUS, value);
        tb.check_eq(value[2:0], SRCH_NOT_FOUND, "SRCH_STATUS.STATE after the end");
        tb.check_eq(value[8], 1, "SRCH_STATUS.RATE_ERROR after the end");
        tb.apb.read_check(REG_SRCH_CTRL, CtrlFirst & ~32'h1, '1,
                          "SRCH_CTRL after the refused START");

        // Taken a few cycles after the end
        tb.apb.write(REG_SRCH_CTRL, CtrlSecond);
        tb.apb.read_check(REG_SRCH_CTRL, CtrlSecond, '1, "SRCH_CTRL after the next START");
        $display("search_end: the next START taken, the second search runs");
        abort_second_search();
      end
      tb.ant.stop();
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
      setup_search();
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
      tb.apb.read_check(REG_SRCH_CTRL, 32'h0000_402D, '1, "SRCH_CTRL after the start on noise");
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
