// Cover points of the test plan

module pxo_tb_cover
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
();

  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam logic [1:0] RESP_DECERR = 2'b11;
  localparam int unsigned HALF_LATER = ABS_SLOT_HALF - 1;

  logic clk;
  logic port_rst_n;
  logic rst_n;

  assign clk = pxo_tb_top.clk;
  assign port_rst_n = pxo_tb_top.dut.rst_n;
  assign rst_n = pxo_tb_top.dut.rst_sync_n;

  // APB accesses by address
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic                  pready;
  logic                  pslverr;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic                  write_access;
  logic                  push_access;
  logic                  abs_slot_access;
  logic                  carrier_access;

  assign psel = pxo_tb_top.dut.psel;
  assign penable = pxo_tb_top.dut.penable;
  assign pwrite = pxo_tb_top.dut.pwrite;
  assign pready = pxo_tb_top.dut.pready;
  assign pslverr = pxo_tb_top.dut.pslverr;
  assign paddr = pxo_tb_top.dut.paddr;
  assign pwdata = pxo_tb_top.dut.pwdata;
  assign write_access = psel && penable && pwrite && pready;
  assign push_access = write_access && (paddr == REG_DESC_PUSH);
  assign abs_slot_access = write_access && (paddr == REG_ABS_SLOT);
  assign carrier_access = write_access && (paddr == REG_CARRIER);

  // Control state
  logic                     queue_dispatch;
  logic                     queue_late;
  logic                     queue_examine;
  logic                     queue_cutoff_passed;
  logic [              4:0] queue_count;
  logic [INFLIGHT_W:0]      inflight_count;
  logic                     retire_free;
  abs_slot_t                head_slot;
  abs_slot_t                cur_slot;
  abs_slot_t                next_slot;
  logic                     slot_start;
  logic                     sym_of_slot_written;
  logic                     dp_enable;
  logic                     sr_busy;
  logic                     sr_start;
  logic                     wr_abs_slot;
  logic                     wr_irq_status;
  logic [IRQ_W-1:0]         irq_event;
  logic                     axi_idle;
  logic                     axi_done;
  logic                     ring_full;
  logic                     record_waiting;
  logic [RING_IDX_W-1:0]    ring_wptr;
  logic [RING_IDX_W-1:0]    ring_size;
  logic                     fe_busy;

  assign queue_dispatch = pxo_tb_top.dut.u_ctl.queue_dispatch;
  assign queue_late = pxo_tb_top.dut.u_ctl.queue_late;
  assign queue_examine = pxo_tb_top.dut.u_ctl.u_queue.examine;
  assign queue_cutoff_passed = pxo_tb_top.dut.u_ctl.u_queue.cutoff_passed;
  assign queue_count = 5'(pxo_tb_top.dut.u_ctl.queue_count);
  assign inflight_count = pxo_tb_top.dut.u_ctl.inflight_count;
  assign retire_free = pxo_tb_top.dut.u_ctl.retire_inflight_free;
  assign head_slot = pxo_tb_top.dut.u_ctl.queue_head_desc.slot.abs_slot;
  assign cur_slot = pxo_tb_top.dut.u_ctl.regs_cur_slot;
  assign next_slot = pxo_tb_top.dut.u_ctl.u_regs.u_status.next_slot_q;
  assign slot_start = pxo_tb_top.dut.fram_ctl_slot_start;
  assign sym_of_slot_written = |pxo_tb_top.dut.u_ctl.u_queue.sym_written;
  assign dp_enable = pxo_tb_top.dut.u_ctl.ctl_dp_enable;
  assign sr_busy = pxo_tb_top.dut.u_ctl.sr_busy;
  assign sr_start = pxo_tb_top.dut.u_ctl.regs_sr_start;
  assign wr_abs_slot = pxo_tb_top.dut.u_ctl.u_regs.wr_abs_slot;
  assign wr_irq_status = pxo_tb_top.dut.u_ctl.u_regs.wr_irq_status;
  assign irq_event = pxo_tb_top.dut.u_ctl.u_regs.u_status.irq_event;
  assign axi_idle = pxo_tb_top.dut.u_ctl.axi_idle;
  assign axi_done = pxo_tb_top.dut.u_ctl.axi_retire_done;
  assign ring_full = pxo_tb_top.dut.u_ctl.u_axi.ring_full;
  assign record_waiting = pxo_tb_top.dut.u_ctl.retire_axi_valid;
  assign ring_wptr = pxo_tb_top.dut.u_ctl.regs_ring_wptr;
  assign ring_size = pxo_tb_top.dut.u_ctl.regs_ring_size;
  assign fe_busy = pxo_tb_top.dut.fram_ctl_busy || pxo_tb_top.dut.fft_ctl_busy;

  // Port events
  logic             bvalid;
  logic             bready;
  logic [      1:0] bresp;
  logic             llr_valid;
  logic             llr_ready;
  logic             llr_last;
  logic [LLR_PER_BEAT-1:0] llr_keep;
  llr_tuser_t       llr_user;
  logic             llr_held;
  logic             llr_fire;
  logic             ingress_drop;
  logic             claim;
  logic             done_record;

  assign bvalid = pxo_tb_top.dut.m_axi_bvalid;
  assign bready = pxo_tb_top.dut.m_axi_bready;
  assign bresp = pxo_tb_top.dut.m_axi_bresp;
  assign llr_valid = pxo_tb_top.dut.m_axis_llr_tvalid;
  assign llr_ready = pxo_tb_top.dut.m_axis_llr_tready;
  assign llr_last = pxo_tb_top.dut.m_axis_llr_tlast;
  assign llr_keep = pxo_tb_top.dut.m_axis_llr_tkeep;
  assign llr_user = llr_tuser_t'(pxo_tb_top.dut.m_axis_llr_tuser);
  assign llr_held = llr_valid && !llr_ready;
  assign llr_fire = llr_valid && llr_ready;
  assign ingress_drop = |pxo_tb_top.dut.ingress_ctl_drop;
  assign claim = pxo_tb_top.dut.ctl_reb_claim_valid;
  assign done_record = pxo_tb_top.dut.fft_reb_done_valid;

  // Track dispatches, held beats in a soft reset and disables with slots in flight
  abs_slot_t last_dispatch_slot_q;
  logic      last_dispatch_valid_q;
  logic      held_in_reset_q;
  logic      disabled_in_flight_q;
  int        head_distance;

  assign head_distance = (int'(head_slot) - int'(cur_slot) + int'(ABS_SLOT_MOD)) %
      int'(ABS_SLOT_MOD);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_dispatch_slot_q <= '0;
      last_dispatch_valid_q <= 1'b0;
      held_in_reset_q <= 1'b0;
      disabled_in_flight_q <= 1'b0;
    end else begin
      if (queue_dispatch) begin
        last_dispatch_slot_q <= cur_slot;
        last_dispatch_valid_q <= 1'b1;
      end
      if (!sr_busy) begin
        held_in_reset_q <= 1'b0;
      end else if (llr_held) begin
        held_in_reset_q <= 1'b1;
      end
      if ($fell(dp_enable) && inflight_count != '0) begin
        disabled_in_flight_q <= 1'b1;
      end else if (dp_enable || inflight_count == '0) begin
        disabled_in_flight_q <= 1'b0;
      end
    end
  end

  // Queue, dispatch and in-flight table
  cp_push_refused_full_dispatch :
  cover property (@(posedge clk) push_access && pslverr && queue_count == 5'(QUEUE_DEPTH) &&
                  queue_dispatch);
  cp_two_dispatch_one_slot :
  cover property (@(posedge clk) queue_dispatch && last_dispatch_valid_q &&
                  last_dispatch_slot_q == cur_slot);
  cp_late_behind_dispatched :
  cover property (@(posedge clk) queue_late && inflight_count != '0);
  cp_same_slot_before_cutoff :
  cover property (@(posedge clk) queue_dispatch && sym_of_slot_written);
  cp_same_slot_after_cutoff :
  cover property (@(posedge clk) queue_late && head_slot == cur_slot && queue_cutoff_passed);
  cp_half_range_later :
  cover property (@(posedge clk) queue_examine && head_distance == int'(HALF_LATER));
  cp_half_range_late :
  cover property (@(posedge clk) queue_examine && head_distance == int'(ABS_SLOT_HALF));
  cp_slot_wrap :
  cover property (@(posedge clk) $past(slot_start) && cur_slot == '0 &&
                  $past(cur_slot) == abs_slot_t'(ABS_SLOT_MOD - 1));
  cp_four_in_flight_at_start :
  cover property (@(posedge clk) slot_start && inflight_count >= (INFLIGHT_W + 1)'(4));

  // Completion records
  cp_axi_slverr :
  cover property (@(posedge clk) bvalid && bready && bresp == RESP_SLVERR);
  cp_axi_decerr :
  cover property (@(posedge clk) bvalid && bready && bresp == RESP_DECERR);
  cp_ring_wrap :
  cover property (@(posedge clk) axi_done && ring_wptr + 1'b1 == ring_size);
  cp_ring_full_waiting :
  cover property (@(posedge clk) ring_full && record_waiting && ring_size >= RING_IDX_W'(2));

  // Soft and hardware reset
  cp_abort_after_held :
  cover property (@(posedge clk) llr_fire && llr_user.aborted && held_in_reset_q);
  cp_soft_reset_burst_open :
  cover property (@(posedge clk) sr_start && !axi_idle);
  cp_hard_reset_burst_open :
  cover property (@(posedge clk) port_rst_n && rst_n && !axi_idle ##1 !port_rst_n);
  cp_hard_reset_beat_held :
  cover property (@(posedge clk) port_rst_n && rst_n && llr_held ##1 !port_rst_n);
  cp_access_through_reset :
  cover property (@(posedge clk) !rst_n && psel ##1 rst_n && psel && penable && pready);

  // LLR stream and input
  cp_last_partial_keep :
  cover property (@(posedge clk) llr_fire && llr_last && !llr_user.aborted && llr_keep != '1);
  cp_skew_overflow_in_flight :
  cover property (@(posedge clk) rst_n && ingress_drop && inflight_count != '0);

  // Register writes that meet events
  cp_abs_slot_at_slot_start :
  cover property (@(posedge clk) wr_abs_slot && slot_start);
  cp_abs_slot_before_slot_start :
  cover property (@(posedge clk) wr_abs_slot ##1 slot_start);
  cp_w1c_at_event :
  cover property (@(posedge clk) wr_irq_status && (pwdata[IRQ_W-1:0] & irq_event) != '0);
  cp_renumber_queued_equal :
  cover property (@(posedge clk) wr_abs_slot && queue_count != '0 &&
                  pwdata[ABS_SLOT_W-1:0] == next_slot);
  cp_renumber_queued_later :
  cover property (@(posedge clk) wr_abs_slot && queue_count != '0 &&
                  pwdata[ABS_SLOT_W-1:0] != next_slot);
  cp_renumber_queued_enabled :
  cover property (@(posedge clk) wr_abs_slot && queue_count != '0 && dp_enable);
  cp_renumber_queued_disabled :
  cover property (@(posedge clk) wr_abs_slot && queue_count != '0 && !dp_enable);

  // Buffer claims around a done record
  cp_claim_two_before_done :
  cover property (@(posedge clk) claim ##2 done_record);
  cp_claim_one_before_done :
  cover property (@(posedge clk) claim ##1 done_record);
  cp_claim_with_done :
  cover property (@(posedge clk) claim && done_record);
  cp_claim_one_after_done :
  cover property (@(posedge clk) done_record ##1 claim);
  cp_claim_two_after_done :
  cover property (@(posedge clk) done_record ##2 claim);

  // Disable with slots in flight
  cp_disable_in_flight :
  cover property (@(posedge clk) rst_n && $fell(dp_enable) && inflight_count != '0);
  cp_disable_inside_slot :
  cover property (@(posedge clk) rst_n && $fell(dp_enable) && fe_busy);
  cp_soft_reset_after_disable :
  cover property (@(posedge clk) sr_start && disabled_in_flight_q);

  // Writes in and after the cycle the last slot completes
  cp_abs_slot_at_last_done :
  cover property (@(posedge clk) abs_slot_access && pslverr && retire_free &&
                  inflight_count == (INFLIGHT_W + 1)'(1));
  cp_abs_slot_after_last_done :
  cover property (@(posedge clk) retire_free && inflight_count == (INFLIGHT_W + 1)'(1) ##1
                  abs_slot_access && !pslverr);
  cp_locked_at_last_done :
  cover property (@(posedge clk) carrier_access && pslverr && retire_free &&
                  inflight_count == (INFLIGHT_W + 1)'(1));
  cp_locked_after_last_done :
  cover property (@(posedge clk) retire_free && inflight_count == (INFLIGHT_W + 1)'(1) ##1
                  carrier_access && !pslverr);
  cp_locked_front_end_busy :
  cover property (@(posedge clk) carrier_access && pslverr && !dp_enable && fe_busy &&
                  queue_count == '0 && inflight_count == '0);

endmodule
