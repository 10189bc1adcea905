// Control unit checker

module pxo_ctl_chk
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input logic                      psel,
    input logic                      penable,
    input logic     [APB_ADDR_W-1:0] paddr,
    input logic                      pwrite,
    input logic                      pready,
    input logic                      pslverr,
    input logic     [APB_DATA_W-1:0] prdata,
    input win_req_t [     N_WIN-1:0] ctl_win_req,

    // AXI4 write master
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [  AXI_ID_W-1:0] m_axi_bid,

    // Datapath control
    input logic             irq,
    input logic             ctl_dp_clear,
    input logic             ctl_eq_abort,
    input logic             ctl_fram_slip_advance,
    input logic             ctl_fram_slip_retard,
    input logic             ctl_reb_claim_valid,
    input reb_claim_t       ctl_reb_claim,
    input inflight_table_t  ctl_be_table,
    input reb_overrun_vec_t reb_ctl_overrun,
    input logic             ctl_eq_stats_ready,
    input logic             eq_ctl_stats_valid,
    input eq_slot_stats_t   eq_ctl_stats,
    input logic             eq_ctl_abort_done,

    // Internal state
    input logic          [      IRQ_W-1:0] irq_status,
    input logic          [      IRQ_W-1:0] irq_enable,
    input logic                            queue_push,
    input logic          [            7:0] push_tag,
    input logic          [QUEUE_CNT_W-1:0] queue_count,
    input logic                            queue_dispatch,
    input logic                            queue_late,
    input abs_slot_t                       queue_head_slot,
    input abs_slot_t                       cur_slot,
    input logic                            slot_valid,
    input logic          [   INFLIGHT_W:0] inflight_count,
    input inflight_idx_t                   inflight_alloc,
    input logic                            retire_free,
    input logic                            retire_full,
    input logic          [ RETIRE_PTR_W:0] retire_count,
    input logic                            comp_push,
    input logic          [ COMP_CNT_W-1:0] comp_count,
    input seq_t                            comp_seq,
    input logic                            sr_busy,
    input logic                            axi_idle,

    // Slot numbering and the lock
    input logic         ctl_dp_enable,
    input carrier_cfg_t ctl_carrier_cfg,
    input fram_cfg_t    ctl_fram_cfg,
    input logic         fram_ctl_slot_start,
    input logic         fram_ctl_busy,
    input logic         fft_ctl_busy,
    input logic         abs_slot_write,
    input abs_slot_t    next_slot,
    input logic         srch_ctl_slot_valid,
    input logic         srch_ctl_done,
    input logic         ctl_reb_flush
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // APB completes in its first access cycle and drives nothing outside it. A window access
  // whose access phase began in reset waits one cycle for its request to be captured.
  a_apb_ready :
  assert property (psel && penable && $past(rst_n) |-> pready);
  a_apb_window_wait :
  assert property (psel && penable && !pready |=> psel && penable && pready);
  a_apb_error_in_access :
  assert property (pslverr |-> psel && penable);
  a_apb_rdata_idle :
  assert property (!(psel && penable && !pwrite) |-> prdata == '0);

  // The access phase is decoded from the address of the cycle before, which APB4 holds
  a_apb_addr_held :
  assert property (psel && penable |-> $stable(paddr));

  // Window requests only in the completing access cycle, one window at a time
  logic [N_WIN-1:0] win_sel;

  always_comb begin
    for (int unsigned win = 0; win < N_WIN; win++) begin
      win_sel[win] = ctl_win_req[win].sel;
    end
  end

  a_window_in_access :
  assert property (win_sel != '0 |-> psel && penable && pready);
  a_window_one :
  assert property ($onehot0(win_sel));

  // AXI address and data held until accepted
  a_aw_stable :
  assert property (m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(m_axi_awaddr));
  a_w_stable :
  assert property (m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ));
  a_aw_aligned :
  assert property (m_axi_awvalid |-> m_axi_awaddr[5:0] == '0);

  // Response accepted only after the address and every beat
  a_b_after_w :
  assert property (m_axi_bready |-> !m_axi_awvalid && !m_axi_wvalid);
  a_b_id :
  assert property (m_axi_bvalid |-> m_axi_bid == '0);

  // Count beats so that the last of four carries wlast
  logic [BEAT_W-1:0] beat_q;
  logic              burst_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
      burst_open_q <= 1'b0;
    end else begin
      if (m_axi_wvalid && m_axi_wready) begin
        beat_q <= beat_q + 1'b1;
      end
      if ($rose(m_axi_awvalid)) begin
        burst_open_q <= 1'b1;
      end else if (m_axi_bvalid && m_axi_bready) begin
        burst_open_q <= 1'b0;
      end
    end
  end

  a_wlast_fourth :
  assert property (m_axi_wvalid |-> m_axi_wlast == (beat_q == BEAT_W'(REC_BEATS - 1)));
  a_one_burst :
  assert property ($rose(m_axi_awvalid) |-> !burst_open_q);

  // Interrupt follows its registers
  a_irq_level :
  assert property (irq == |(irq_status & irq_enable));

  // Queue never overflows and dispatch takes only the slot in progress
  a_queue_bound :
  assert property (queue_count <= QUEUE_CNT_W'(QUEUE_DEPTH));
  a_push_not_full :
  assert property (queue_push |-> queue_count < QUEUE_CNT_W'(QUEUE_DEPTH));
  a_dispatch_slot :
  assert property (queue_dispatch |-> slot_valid && queue_head_slot == cur_slot && !sr_busy);
  a_leave_one :
  assert property (!(queue_dispatch && queue_late));
  a_leave_not_full :
  assert property (queue_dispatch || queue_late |-> !retire_full);

  // Follow the ring halves that a renumbering left stale
  logic       used_q;
  logic       moved_q;
  logic [1:0] whole_q;
  logic       short_step;
  logic       align;
  int         step;

  assign align = srch_ctl_slot_valid && srch_ctl_done;

  assign step = (int'(next_slot) - int'(cur_slot) + int'(ABS_SLOT_MOD)) % int'(ABS_SLOT_MOD);
  assign short_step = (step >= 1) && (step <= 8191);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q  <= 1'b0;
      moved_q <= 1'b0;
      whole_q <= 2'b11;
    end else if (ctl_dp_clear || align) begin
      used_q  <= 1'b0;
      moved_q <= 1'b0;
      whole_q <= 2'b11;
    end else begin
      used_q <= used_q || fram_ctl_slot_start;
      if ((abs_slot_write || srch_ctl_slot_valid) && (used_q || fram_ctl_slot_start)) begin
        moved_q <= 1'b1;
      end else if (fram_ctl_slot_start) begin
        moved_q <= 1'b0;
      end
      if (fram_ctl_slot_start && moved_q) begin
        if (!((whole_q == 2'b11) && short_step)) begin
          whole_q <= 2'b00;
        end
      end else if (fram_ctl_slot_start && slot_valid) begin
        whole_q[cur_slot[0]] <= 1'b1;
      end
    end
  end

  // Dispatch only into a ring half that a whole slot of this numbering has written
  a_dispatch_clean_half :
  assert property (queue_dispatch |-> whole_q[cur_slot[0]]);

  // Flush the buffer one cycle after the search's alignment, which meets no slot start and
  // no descriptor, so the buffer holds no claim then
  a_flush_after_align :
  assert property (align |=> ctl_reb_flush);
  a_flush_cause :
  assert property (ctl_reb_flush |-> $past(align));
  a_align_no_slot_start :
  assert property (align |-> !fram_ctl_slot_start);
  a_align_nothing_in_flight :
  assert property (align |-> (inflight_count == '0) && (queue_count == '0) && !queue_dispatch);

  // Examine no descriptor between the alignment and the first aligned slot
  a_align_slot_invalid :
  assert property (align |=> !slot_valid);

  // Renumber only with no slot in flight
  a_abs_slot_when_empty :
  assert property (abs_slot_write |-> inflight_count == '0);

  // Locked registers hold while enabled, in a soft reset, with slots queued or in flight, or
  // while a symbol finishes in the framer and the FFT
  a_locked_stable :
  assert property (ctl_dp_enable || sr_busy || queue_count != '0 || inflight_count != '0 ||
                   fram_ctl_busy || fft_ctl_busy |=>
                   $stable(
      ctl_carrier_cfg
  ) && $stable(
      ctl_fram_cfg
  ));

  // Change the configuration ports only at the end of a write to their registers, and enable the
  // datapath two cycles after the last change at the earliest, as the timing exception on these
  // ports assumes
  logic config_write;

  assign config_write = psel && penable && pready && pwrite && !pslverr &&
      (paddr == REG_CARRIER || paddr == REG_F0_PHASE || paddr == REG_SSB_CENTER ||
       paddr == REG_TIMING);

  a_config_change_cause :
  assert property (!$stable(ctl_carrier_cfg) || !$stable(ctl_fram_cfg) |-> $past(config_write));
  a_config_settled_at_enable :
  assert property ($rose(ctl_dp_enable) |->
                   (ctl_carrier_cfg == $past(ctl_carrier_cfg, 2)) &&
                   (ctl_fram_cfg == $past(ctl_fram_cfg, 2)));

  // Back-off is the effective B of the carrier while the datapath runs
  a_backoff_effective :
  assert property (ctl_dp_enable |-> (ctl_fram_cfg.backoff != '0) &&
                   (ctl_fram_cfg.backoff <= (9'd36 << ctl_carrier_cfg.fft_size)));

  // In-flight table: count matches valid entries, allocation into a free entry
  logic [INFLIGHT_W:0] valid_entries;

  always_comb begin
    valid_entries = '0;
    for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
      valid_entries = valid_entries + (INFLIGHT_W + 1)'(ctl_be_table[idx].valid);
    end
  end

  a_inflight_count :
  assert property (inflight_count == valid_entries);
  a_inflight_bound :
  assert property (inflight_count <= (INFLIGHT_W + 1)'(INFLIGHT_DEPTH));
  a_alloc_free_entry :
  assert property (queue_dispatch |-> !ctl_be_table[inflight_alloc].valid);
  a_claim_entry :
  assert property (ctl_reb_claim_valid |->
                   ctl_be_table[inflight_alloc - 1'b1].valid &&
                   ctl_reb_claim.idx == inflight_alloc - 1'b1 &&
                   ctl_be_table[inflight_alloc - 1'b1].desc.slot.abs_slot == ctl_reb_claim.abs_slot &&
                   ctl_reb_claim.eq_mask != '0 &&
                   (ctl_reb_claim.dmrs_mask & ~ctl_reb_claim.eq_mask) == '0);

  // Every entry that an overrun report names is in flight with the report's slot, and it alone
  // is marked: an entry named by a valid lane reads OVERRUN from the next cycle, and an entry
  // that no lane names keeps its flag
  inflight_mask_t victim_hit;
  inflight_mask_t victim_stray;

  always_comb begin
    victim_hit   = '0;
    victim_stray = '0;
    for (int unsigned lane = 0; lane < N_REB_OVERRUN; lane++) begin
      for (int unsigned idx = 0; idx < INFLIGHT_DEPTH; idx++) begin
        if (reb_ctl_overrun[lane].valid && reb_ctl_overrun[lane].victims[idx]) begin
          if (ctl_be_table[idx].valid &&
              (ctl_be_table[idx].desc.slot.abs_slot == reb_ctl_overrun[lane].abs_slot)) begin
            victim_hit[idx] = 1'b1;
          end else begin
            victim_stray[idx] = 1'b1;
          end
        end
      end
    end
  end

  a_overrun_victim_in_flight :
  assert property (disable iff (!rst_n || ctl_dp_clear) victim_stray == '0);

  for (genvar idx = 0; idx < INFLIGHT_DEPTH; idx++) begin : g_overrun_mark
    logic entry_stays;

    assign entry_stays = ctl_be_table[idx].valid && !(retire_free && (eq_ctl_stats.idx == idx)) &&
        !(queue_dispatch && (inflight_alloc == idx));

    a_overrun_marked :
    assert property (disable iff (!rst_n || ctl_dp_clear)
                     entry_stays |=> ctl_be_table[idx].overrun == $past(
        ctl_be_table[idx].overrun || victim_hit[idx]
    ));
  end

  // Statistics arrive in ring order for a valid entry and are held until taken
  inflight_idx_t free_model_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_model_q <= '0;
    end else if (ctl_dp_clear) begin
      free_model_q <= '0;
    end else if (retire_free) begin
      free_model_q <= free_model_q + 1'b1;
    end
  end

  a_stats_ring_order :
  assert property (eq_ctl_stats_valid && ctl_eq_stats_ready && !sr_busy |->
                   eq_ctl_stats.idx == free_model_q && ctl_be_table[eq_ctl_stats.idx].valid);
  a_stats_hold :
  assert property (eq_ctl_stats_valid && !ctl_eq_stats_ready |=> eq_ctl_stats_valid && $stable(
      eq_ctl_stats
  ));
  a_stats_abort_only_in_reset :
  assert property (eq_ctl_stats_valid && eq_ctl_stats.aborted |-> sr_busy);

  // Records leave in push order
  seq_t last_seq_q;
  logic last_seq_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_seq_q <= '0;
      last_seq_valid_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      last_seq_valid_q <= 1'b0;
    end else if (comp_push) begin
      last_seq_q <= comp_seq;
      last_seq_valid_q <= 1'b1;
    end
  end

  a_record_order :
  assert property (comp_push && last_seq_valid_q |-> comp_seq == last_seq_q + 1'b1);
  a_comp_bound :
  assert property (comp_count <= COMP_CNT_W'(COMP_FIFO_DEPTH));
  a_comp_push_not_full :
  assert property (comp_push |-> comp_count < COMP_CNT_W'(COMP_FIFO_DEPTH));

  // Follow every descriptor from its push to its record, as the proof does for one. Records
  // leave in push order, so the descriptors not yet written are numbered from expect_q.
  localparam int unsigned TRACK_W = 6;
  localparam int unsigned SEQ_BEAT = 2;

  seq_t                                pushed_q;
  seq_t                                left_q;
  seq_t                                expect_q;
  logic      [(1 << TRACK_W)-1:0][7:0] track_tag_q;
  logic      [(1 << TRACK_W)-1:0]      track_late_q;
  logic                                record_done;
  logic                                head_leave;
  comp_rec_t                           beat_view;
  seq_t                                held;

  assign record_done = m_axi_bvalid && m_axi_bready;
  assign head_leave  = queue_dispatch || queue_late;
  assign beat_view   = comp_rec_t'({REC_BEATS{m_axi_wdata}});

  // Only the tag, the status and the sequence number are followed
  logic unused_beat_view;

  assign unused_beat_view = ^beat_view;
  assign held = seq_t'(queue_count) + seq_t'(retire_count) + seq_t'(comp_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      left_q   <= '0;
      expect_q <= '0;
    end else begin
      if (queue_push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (ctl_dp_clear) begin
        left_q   <= pushed_q;
        expect_q <= pushed_q;
      end else begin
        if (head_leave) begin
          left_q <= left_q + 1'b1;
        end
        if (record_done) begin
          expect_q <= expect_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (queue_push) begin
      track_tag_q[pushed_q[TRACK_W-1:0]] <= push_tag;
    end
    if (head_leave) begin
      track_late_q[left_q[TRACK_W-1:0]] <= queue_late;
    end
  end

  a_record_seq :
  assert property (m_axi_wvalid && m_axi_wready && beat_q == BEAT_W'(SEQ_BEAT) |->
                   beat_view.seq == expect_q);
  a_record_tag :
  assert property (m_axi_wvalid && m_axi_wready && beat_q == '0 |->
                   beat_view.tag == track_tag_q[expect_q[TRACK_W-1:0]]);
  a_record_late :
  assert property (m_axi_wvalid && m_axi_wready && beat_q == '0 |->
                   (beat_view.status == ST_LATE) == track_late_q[expect_q[TRACK_W-1:0]]);
  a_held_count :
  assert property (pushed_q - expect_q == held);

  // Soft reset: clear lasts two cycles after the drain
  a_clear_two :
  assert property ($rose(ctl_dp_clear) |=> ctl_dp_clear ##1 !ctl_dp_clear);
  a_clear_drained :
  assert property (ctl_dp_clear |-> axi_idle && !ctl_eq_abort && sr_busy);
  a_abort_hold :
  assert property (ctl_eq_abort && !eq_ctl_abort_done |=> ctl_eq_abort);
  a_no_issue_in_reset :
  assert property (sr_busy && !m_axi_awvalid |=> !$rose(m_axi_awvalid));

  // One slip direction at a time
  a_slip_one :
  assert property (!(ctl_fram_slip_advance && ctl_fram_slip_retard));

endmodule
