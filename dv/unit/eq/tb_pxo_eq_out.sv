// Equalizer LLR output under a soft reset

module tb_pxo_eq_out;
  import pxo_pkg::*;
  import pxo_eq_pkg::*;

  localparam int unsigned FIFO_BEATS = 32;

  logic                           clk;
  logic                           rst_n;
  logic                           ctl_dp_clear;
  logic                           eq_abort;
  logic                           push;
  eq_beat_t                       push_beat;
  logic                           beat_pop;
  logic                           stats_closed;
  logic                           abort_done;
  logic                           tvalid;
  logic                           tready;
  logic        [  LLR_DATA_W-1:0] tdata;
  logic        [LLR_PER_BEAT-1:0] tkeep;
  logic                           tlast;
  logic        [ LLR_TUSER_W-1:0] tuser;
  logic                           unused_outputs;

  // Beats offered by the driver, beats seen by the sink
  eq_beat_t                       to_send        [$];
  int unsigned                    in_fifo;
  eq_beat_t                       received       [$];
  llr_tuser_t                     received_user  [$];
  int unsigned                    done_pulses;
  int unsigned                    errors;
  string                          test_name;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  pxo_eq_out u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .eq_abort          (eq_abort),
      .pack_out_push     (push),
      .pack_out_beat     (push_beat),
      .out_issue_beat_pop(beat_pop),
      .out_stats_closed  (stats_closed),
      .eq_ctl_abort_done (abort_done),
      .m_axis_llr_tvalid (tvalid),
      .m_axis_llr_tready (tready),
      .m_axis_llr_tdata  (tdata),
      .m_axis_llr_tkeep  (tkeep),
      .m_axis_llr_tlast  (tlast),
      .m_axis_llr_tuser  (tuser)
  );

  assign unused_outputs = stats_closed;

  // A beat of a slot with a recognizable payload
  function automatic eq_beat_t make_beat(input logic [7:0] tag, input logic [7:0] index,
                                         input bit first, input bit last);
    eq_beat_t beat;
    beat = '0;
    beat.tag = tag;
    beat.first = first;
    beat.last = last;
    beat.keep = '1;
    beat.data = {tag, index, 112'h0};
    return beat;
  endfunction

  task automatic queue_slot(input logic [7:0] tag, input int unsigned beats);
    for (int unsigned i = 0; i < beats; i++) begin
      to_send.push_back(make_beat(tag, 8'(i), i == 0, i == beats - 1));
    end
  endtask

  // Push a beat whenever the 32 beats of the FIFO have room, as the issue stage's credits do
  always @(negedge clk) begin
    push = 1'b0;
    if (rst_n && !eq_abort && to_send.size() != 0 && in_fifo < FIFO_BEATS) begin
      push = 1'b1;
      push_beat = to_send.pop_front();
    end
  end

  always @(posedge clk) begin
    if (!rst_n || ctl_dp_clear) begin
      in_fifo <= 0;
    end else begin
      in_fifo <= in_fifo + (push ? 1 : 0) - (beat_pop ? 1 : 0);
    end
    if (rst_n && tvalid && tready) begin
      eq_beat_t   beat;
      llr_tuser_t user;
      user = llr_tuser_t'(tuser);
      beat.tag = user.tag;
      beat.first = user.first;
      beat.last = tlast;
      beat.keep = tkeep;
      beat.data = tdata;
      received.push_back(beat);
      received_user.push_back(user);
    end
    if (rst_n && abort_done) begin
      done_pulses++;
    end
  end

  task automatic reset_all();
    rst_n = 1'b0;
    ctl_dp_clear = 1'b0;
    eq_abort = 1'b0;
    tready = 1'b0;
    to_send.delete();
    received.delete();
    received_user.delete();
    done_pulses = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  task automatic expect_beat(input int unsigned index, input logic [7:0] tag, input bit aborted,
                             input string what);
    if (index >= received.size()) begin
      $display("eq_out: FAIL %s: beat %0d missing, %0d received", what, index, received.size());
      errors++;
      return;
    end
    if (received[index].tag != tag || received_user[index].aborted != aborted) begin
      $display("eq_out: FAIL %s: beat %0d has tag 0x%02h abort %0d, expected tag 0x%02h abort %0d",
               what, index, received[index].tag, received_user[index].aborted, tag, aborted);
      errors++;
    end
    if (aborted && (received[index].keep != '0 || !received[index].last ||
                    received[index].first)) begin
      $display("eq_out: FAIL %s: abort beat %0d with tkeep %04h last %0d first %0d", what, index,
               received[index].keep, received[index].last, received[index].first);
      errors++;
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "eq_out_unit";
    end
    rst_n = 1'b1;
    #(1ps);
    reset_all();

    // A complete slot, then the first beat of the next slot waits when the abort comes
    $display("eq_out: case 1, abort with the first beat of slot 0x22 on the port");
    queue_slot(8'h11, 3);
    tready = 1'b1;
    repeat (20) @(negedge clk);
    tready = 1'b0;
    queue_slot(8'h22, 10);
    repeat (20) @(negedge clk);
    eq_abort = 1'b1;
    repeat (10) @(negedge clk);
    tready = 1'b1;
    repeat (20) @(negedge clk);
    if (received.size() != 5) begin
      $display("eq_out: FAIL case 1: %0d beats received, expected 3, the held one and the abort",
               received.size());
      errors++;
    end
    expect_beat(3, 8'h22, 1'b0, "case 1 held first beat");
    expect_beat(4, 8'h22, 1'b1, "case 1 abort beat");
    if (done_pulses != 1) begin
      $display("eq_out: FAIL case 1: %0d abort acknowledges", done_pulses);
      errors++;
    end

    // A sink ready every second cycle keeps the skid register full whenever it is ready. The
    // abort rises in a ready cycle, so only the beat on the port may still go.
    $display("eq_out: case 2, abort in a ready cycle of a sink ready every second cycle");
    reset_all();
    queue_slot(8'h33, 60);
    begin
      int unsigned taken_at_abort;
      bit          waiting_at_abort;
      bit          skid_at_abort;
      int unsigned cycles;
      cycles = 0;
      forever begin
        tready = !tready;
        if (received.size() >= 20 && tready && tvalid && u_dut.skid_valid_q) begin
          break;
        end
        @(negedge clk);
        cycles++;
        if (cycles > 1000) begin
          $display("eq_out: FAIL case 2: no ready cycle with the skid register full");
          errors++;
          break;
        end
      end
      eq_abort = 1'b1;
      skid_at_abort = u_dut.skid_valid_q;
      waiting_at_abort = tvalid && !tready;
      @(posedge clk);
      #(1ps);
      taken_at_abort = received.size();
      @(negedge clk);
      tready = 1'b1;
      repeat (20) @(negedge clk);
      $display("eq_out: case 2, %0d beats taken up to the abort cycle, skid full %0d",
               taken_at_abort, skid_at_abort);
      if (received.size() != taken_at_abort + (waiting_at_abort ? 1 : 0) + 1) begin
        $display("eq_out: FAIL case 2: %0d beats received, expected %0d and the abort beat",
                 received.size(), taken_at_abort + (waiting_at_abort ? 1 : 0));
        errors++;
      end
      expect_beat(received.size() - 1, 8'h33, 1'b1, "case 2 abort beat");
      for (int unsigned i = 0; i + 1 < received.size(); i++) begin
        if (received[i].data[119:112] != 8'(i)) begin
          $display("eq_out: FAIL case 2: beat %0d carries beat %0d of the slot", i,
                   received[i].data[119:112]);
          errors++;
        end
      end
    end

    $display("eq_out: %0d errors", errors);
    if (errors == 0) begin
      $display("PASS %s", test_name);
    end else begin
      $display("FAIL %s", test_name);
    end
    $finish;
  end

endmodule
