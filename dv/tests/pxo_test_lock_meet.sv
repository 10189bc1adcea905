// Renumbering and locked writes in the cycle the last slot in flight completes

module pxo_test_lock_meet
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned FFT = 0;
  localparam int unsigned N_RB = 24;
  localparam int unsigned FIRST_SLOT = 500;
  localparam longint SLOT_CLOCKS = 23040;
  localparam logic [31:0] CARRIER_VALUE = 32'(N_RB) << 16 | 32'(FFT);
  localparam logic [31:0] CARRIER_OTHER = 32'd20 << 16 | 32'(FFT);

  // Falling edges since time zero, and those that saw the statistics handshake
  longint edges;
  longint completions[$];
  initial edges = 0;
  always @(negedge tb.clk) begin
    edges = edges + 1;
`ifdef PXO_TB_UNIT_MON
    if (tb.dut.eq_ctl_stats_valid && tb.dut.ctl_eq_stats_ready) begin
      completions.push_back(edges);
    end
`endif
  end

  int unsigned tag;
  longint      latency;

  task automatic release_at(input longint target);
    while (edges < target) begin
      @(negedge tb.clk);
      #1ps;
    end
    tb.sink.release_stall();
  endtask

  // Run one slot with its last LLR beat held, and release it at a known falling edge. The
  // statistics handshake follows the last beat after a fixed latency, measured by the first
  // call. A write, when asked for, has its access phase at the given offset from the release.
  task automatic held_slot(input bit disable_first, input bit do_write, input longint offset,
                           input logic [11:0] addr, input logic [31:0] data, output bit err);
    slot_desc_t  d;
    int unsigned seq;
    int unsigned current;
    int unsigned beats;
    longint      release_edge;
    int unsigned seen;

    // A small slot, the last of its beats kept back by the sink
    tb.fw.current_slot(current);
    tag++;
    d = desc_default(current + 1, tag);
    d.alloc.rb_count = 9'd2;
    tb.fw.pxo_slot(d, seq);
    tb.expect_ok(d, seq, 1'b0);
    beats = (desc_llr_count(d) + LLR_PER_BEAT - 1) / LLR_PER_BEAT;
    tb.sink.stall_after_beats(beats - 1);
    tb.dog.arm(64'd3 * SLOT_CLOCKS, "the held last beat");
    while (!tb.sink.beat_waiting()) begin
      @(negedge tb.clk);
    end
    tb.dog.disarm();
    tb.check(tb.m_axis_llr_tlast, "the held beat is not the last of its slot");
    if (disable_first) begin
      tb.fw.pxo_disable();
      wait_fe_idle();
    end

    // Release the beat and write at the offset
    seen = completions.size();
    release_edge = edges + 20;
    err = 1'b0;
    fork
      release_at(release_edge);
      if (do_write) begin
        tb.apb.write_at(release_edge + offset, addr, data, err);
      end
    join
    tb.run_cycles(200);
    tb.check_eq(completions.size(), seen + 1, "statistics handshakes after the release");
    if (latency < 0) begin
      latency = completions[seen] - release_edge;
      $display("lock_meet: statistics accepted %0d cycles after the release", latency);
    end
    tb.check_eq(completions[seen] - release_edge, latency, "cycles from release to handshake");
    if (do_write) begin
      $display("lock_meet: write of 0x%03h %0d cycles after the handshake: %s", addr,
               release_edge + offset - completions[seen], err ? "refused" : "accepted");
    end
  endtask

  // Wait for the symbol that a disable lets finish, which keeps the locked registers locked
  task automatic wait_fe_idle();
    logic   [31:0] status;
    longint        start;
    start = tb.apb.cycle;
    forever begin
      tb.apb.read(REG_STATUS, status);
      if (!status[3]) begin
        break;
      end
      if (tb.apb.cycle - start > 64'd8192) begin
        tb.fail("STATUS.FE_BUSY still high 8,192 cycles after the disable");
      end
    end
  endtask

  task automatic expect_next_slot(input int unsigned slot, input string why);
    int unsigned index;
    index = int'(tb.ant.accepted_min() / slot_samples(FFT));
    tb.wait_slot_point(index + 1, 0, 300);
    tb.expect_abs_slot(slot, why);
  endtask

  initial begin
    if (tb.test_is("top_lock_meet")) begin
      bit          err;
      int unsigned current;
`ifndef PXO_TB_UNIT_MON
      tb.fail("this test needs the statistics handshake of the internal interface monitors");
`endif
      tag = 0;
      latency = -1;
      tb.dog.set_limit(64'd16 * SLOT_CLOCKS);
      tb.setup_basic(FFT, N_RB, FIRST_SLOT);
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 1, 0);

      // Measure the latency from the release to the handshake
      held_slot(1'b0, 1'b0, 0, REG_ABS_SLOT, 32'd0, err);

      // ABS_SLOT in the cycle of the handshake is refused, and the numbering goes on
      held_slot(1'b0, 1'b1, latency, REG_ABS_SLOT, 32'd900, err);
      tb.check(err, "ABS_SLOT write in the cycle the last slot completed was accepted");
      tb.fw.current_slot(current);
      expect_next_slot(current + 1, "after a refused write");

      // CARRIER in the cycle of the handshake, with the datapath disabled, is refused
      held_slot(1'b1, 1'b1, latency, REG_CARRIER, CARRIER_OTHER, err);
      tb.check(err, "CARRIER write in the cycle the last slot completed was accepted");
      tb.apb.read_check(REG_CARRIER, CARRIER_VALUE, '1, "CARRIER after the refused write");

      // One cycle later it is accepted
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 1, 0);
      held_slot(1'b1, 1'b1, latency + 1, REG_CARRIER, CARRIER_OTHER, err);
      tb.check(!err, "CARRIER write in the cycle after the last slot completed was refused");
      tb.apb.read_check(REG_CARRIER, CARRIER_OTHER, '1, "CARRIER after the accepted write");
      tb.apb.write(REG_CARRIER, CARRIER_VALUE);

      // ABS_SLOT one cycle after the handshake is accepted and names the next slot
      tb.fw.pxo_enable();
      tb.wait_slot_point(0, 1, 0);
      held_slot(1'b0, 1'b1, latency + 1, REG_ABS_SLOT, 32'd900, err);
      tb.check(!err, "ABS_SLOT write in the cycle after the last slot completed was refused");
      expect_next_slot(900, "after the accepted write");

      tb.wait_all(64'd2 * SLOT_CLOCKS, "every record");
      tb.pass();
    end
  end

endmodule
