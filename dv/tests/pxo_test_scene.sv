// Shared scenes of the top-level tests

module pxo_test_scene
  import pxo_pkg::*;
  import pxo_tb_pkg::*;
();

  localparam int unsigned LATE_TAG = 8'h10;
  localparam int unsigned OPEN_TAG = 8'h11;

  slot_desc_t late_desc;
  slot_desc_t open_desc;

  // Reach mid-slot with the LLR stream held and a record burst half sent
  task automatic mid_slot_held(input longint bound, input bit record_may_be_cut);
    int unsigned seq;
    longint      waited;
    tb.setup_basic(0, 24, 100);
    tb.fw.irq_enable(8'hFF);

    // A late descriptor makes a record at once, a full one streams many beats
    late_desc = desc_default(99, LATE_TAG);
    open_desc = desc_default(100, OPEN_TAG);
    open_desc.alloc.rb_count = 9'd24;
    open_desc.mode.layers = 3'd2;
    open_desc.mode.qam = QAM_16;
    open_desc.mode.cdm_no_data = 2'd2;
    open_desc.dmrs.port = {4'd3, 4'd2, 4'd1, 4'd0};
    tb.fw.pxo_slot(late_desc, seq);
    tb.expect_late(late_desc, seq, record_may_be_cut);
    tb.fw.pxo_slot(open_desc, seq);
    tb.sb.expect_slot(OPEN_TAG, 100, desc_llr_count(open_desc), 1'b1);

    // Hold the third beat of the burst and the fourth LLR beat
    tb.mem.w_stall_beat = 2;
    tb.sink.stall_after_beats(3);
    tb.fw.pxo_enable();

    waited = 0;
    while (!(tb.sink.beat_waiting() && tb.sink.beats_total == 3 && tb.mem.burst_open() &&
             tb.mem.beats_waiting() == 2)) begin
      @(posedge tb.clk);
      waited++;
      if (waited > bound) begin
        tb.fail($sformatf({"scene not reached in %0d cycles: LLR beats %0d, beat waiting %0d, ",
                           "burst open %0d, W beats %0d"}, bound, tb.sink.beats_total,
                          tb.sink.beat_waiting(), tb.mem.burst_open(),
                          tb.mem.beats_waiting()));
      end
    end
    $display("scene: LLR beat 3 of tag 0x%02h held and record burst open after %0d cycles",
             OPEN_TAG, waited);
  endtask

endmodule
