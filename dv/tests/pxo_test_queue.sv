// Queue fill, refused pushes and completion order

module pxo_test_queue
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  int unsigned late_expected;

  function automatic slot_desc_t make(input int unsigned slot, input int unsigned tag);
    slot_desc_t d;
    d = desc_default(slot, tag);
    d.alloc.rb_start = 9'(2 * (tag % 10));
    d.alloc.rb_count = 9'd2;
    d.mode.qam = qam_e'(tag % 4);
    return d;
  endfunction

  task automatic push(input int unsigned slot, input int unsigned tag, input bit late);
    slot_desc_t d;
    int unsigned seq;
    d = make(slot, tag);
    tb.fw.pxo_slot(d, seq);
    expect_outcome(d, seq, late);
  endtask

  task automatic expect_outcome(input slot_desc_t d, input int unsigned seq, input bit late);
    if (late) begin
      tb.expect_late(d, seq);
      late_expected++;
    end else begin
      tb.expect_ok(d, seq, 1'b0);
    end
  endtask

  task automatic expect_queue_status(input int unsigned count, input int unsigned next_seq,
                                     input string when);
    logic [31:0] value;
    tb.apb.read(REG_QUEUE_STATUS, value);
    tb.check_eq(value[4:0], count, {"QUEUE_STATUS count ", when});
    tb.check_eq(value[8], count == QUEUE_DEPTH, {"QUEUE_STATUS full ", when});
    tb.check_eq(value[31:16], next_seq, {"QUEUE_STATUS next sequence ", when});
  endtask

  // Push back to back around a slot start until one push is accepted
  task automatic storm(input int unsigned k, input int unsigned phase, input slot_desc_t d);
    logic [31:0] rdata;
    bit          err;
    int unsigned refused;
    longint      accepted_cycle;
    logic [31:0] value;
    tb.fw.pxo_stage(d);
    tb.ant.wait_vectors(tb.slot_vector(k) - 8);
    repeat (phase) @(negedge tb.clk);
    refused = 0;
    @(negedge tb.clk);
    forever begin
      repeat (tb.apb.gap) @(negedge tb.clk);
      tb.apb.issue(1'b1, REG_DESC_PUSH, 32'h1, 4'hF, rdata, err);
      if (!err) begin
        break;
      end
      refused++;
      if (refused > 2000) begin
        tb.fail("no push accepted within 2000 attempts after the slot start");
      end
    end
    accepted_cycle = tb.apb.done_cycle;
    tb.apb.read(REG_QUEUE_STATUS, value);
    tb.check(value[4:0] <= QUEUE_DEPTH, $sformatf("queue count %0d above 16", value[4:0]));
    $display("queue: storm at slot %0d phase %0d: %0d pushes refused, accepted at cycle %0d",
             k, phase, refused, accepted_cycle);
`ifdef PXO_TB_UNIT_MON
    tb.check(accepted_cycle >= slot_start_cycle + 2,
             $sformatf("push accepted in cycle %0d, slot start pulse in cycle %0d",
                       accepted_cycle, slot_start_cycle));
    if (accepted_cycle - 2 == slot_start_cycle + 1) begin
      $display("queue: cover push refused in the dispatch cycle of a full queue");
    end
`endif
  endtask

`ifdef PXO_TB_UNIT_MON
  // Last slot start pulse, in the APB model's cycle count
  longint slot_start_cycle;
  initial slot_start_cycle = -10;
  always @(posedge tb.clk) begin
    if (tb.dut.fram_ctl_slot_start) begin
      slot_start_cycle <= tb.apb.cycle;
    end
  end
`endif

  initial begin
    if (tb.test_is("top_queue")) begin
      int          slots[16];
      bit          lates[16];
      slot_desc_t  d;
      int unsigned seq;
      logic [31:0] late_count;
      late_expected = 0;
      tb.dog.set_limit(64'd20 * 23040);
      tb.setup_basic(0, 24, 100);
      tb.fw.pxo_timing(200, 4);
      tb.sink.set_periodic(3, 2);

      // Fill the queue while disabled
      slots = '{100, 100, 99, 101, 102, 101, 103, 103, 104, 105, 105, 104, 106, 107, 107, 108};
      lates = '{0, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0, 1, 0, 0, 0, 0};
      for (int i = 0; i < 16; i++) begin
        expect_queue_status(i, i, "while filling");
        push(slots[i], i + 1, lates[i]);
      end
      expect_queue_status(16, 16, "when full");
      d = make(120, 99);
      tb.fw.pxo_stage(d);
      tb.fw.pxo_push(1'b1, seq);
      expect_queue_status(16, 16, "after a push to the full queue");

      // Dispatch at the first slot start while pushes keep coming
      tb.fw.pxo_enable();
      d = make(109, 17);
      storm(0, 0, d);
      expect_outcome(d, 16, 1'b0);
      push(109, 18, 1'b0);
      push(110, 19, 1'b0);
      tb.run_cycles(20);
      expect_queue_status(16, 19, "after refilling");
      d = make(110, 20);
      storm(1, 1, d);
      expect_outcome(d, 19, 1'b0);

      tb.wait_all(64'd3 * 23040, "every record in push order");
      tb.apb.read(REG_LATE_CNT, late_count);
      tb.check_eq(late_count, late_expected, "LATE_CNT");
      expect_queue_status(0, 20, "at the end");
      tb.pass();
    end
  end

endmodule
