// Control unit proof harness

module pxo_ctl_fv
  import pxo_pkg::*;
  import pxo_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [APB_ADDR_W-1:0] paddr,
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [           2:0] pprot,

    input logic                m_axi_awready,
    input logic                m_axi_wready,
    input logic                m_axi_bvalid,
    input logic [AXI_ID_W-1:0] m_axi_bid,
    input logic [         1:0] m_axi_bresp,

    input logic                         fram_ctl_slot_start,
    input logic                         fram_ctl_slip_done,
    input logic                         fram_ctl_busy,
    input logic                         fft_ctl_busy,
    input logic             [N_ANT-1:0] ingress_ctl_drop,
    input logic                         ingress_ctl_align_lost,
    input reb_sym_table_t               reb_sym_table,
    input reb_overrun_vec_t             reb_ctl_overrun,
    input logic                         mmse_ctl_clamp,
    input inflight_idx_t                mmse_ctl_clamp_idx,
    input logic                         eq_ctl_stats_valid,
    input eq_slot_stats_t               eq_ctl_stats,
    input logic                         eq_ctl_abort_done,
    input logic                         chest_ctl_meas_valid,
    input chest_meas_t                  chest_ctl_meas,
    input trk_stats_t                   trk_ctl_stats,
    input logic             [     15:0] trk_ctl_drift,
    input logic                         trk_ctl_fll_on,
    input logic                         trk_ctl_dll_on,
    input win_rsp_t         [N_WIN-1:0] win_ctl_rsp,
    input logic                         srch_ctl_busy,
    input logic                         srch_ctl_done,
    input logic                         srch_ctl_slot_valid,
    input abs_slot_t                    srch_ctl_slot,

    // Free choice of the descriptor to follow
    input logic watch_pick
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned PTR_W = 4;
  localparam int unsigned HELD_W = 7;
  localparam int unsigned SEQ_BEAT = 2;
  localparam logic [BEAT_W-1:0] BEAT_LAST = BEAT_W'(REC_BEATS - 1);

  logic            [APB_DATA_W-1:0] prdata;
  logic                             pready;
  logic                             pslverr;

  logic                             m_axi_awvalid;
  logic            [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic            [  AXI_ID_W-1:0] m_axi_awid;
  logic            [           7:0] m_axi_awlen;
  logic            [           2:0] m_axi_awsize;
  logic            [           1:0] m_axi_awburst;
  logic                             m_axi_awlock;
  logic            [           3:0] m_axi_awcache;
  logic            [           2:0] m_axi_awprot;
  logic            [           3:0] m_axi_awqos;
  logic                             m_axi_wvalid;
  logic            [AXI_DATA_W-1:0] m_axi_wdata;
  logic            [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                             m_axi_wlast;
  logic                             m_axi_bready;

  logic                             irq;
  logic                             ctl_dp_enable;
  logic                             ctl_dp_clear;
  carrier_cfg_t                     ctl_carrier_cfg;
  ingress_cfg_t                     ctl_ingress_cfg;
  fram_cfg_t                        ctl_fram_cfg;
  be_cfg_t                          ctl_be_cfg;
  logic                             ctl_fram_slip_advance;
  logic                             ctl_fram_slip_retard;
  abs_slot_t                        ctl_fram_abs_slot;
  logic                             ctl_reb_claim_valid;
  reb_claim_t                       ctl_reb_claim;
  logic                             ctl_reb_flush;
  inflight_table_t                  ctl_be_table;
  logic                             ctl_eq_abort;
  logic                             ctl_eq_stats_ready;
  win_req_t        [     N_WIN-1:0] ctl_win_req;
  logic                             ctl_srch_idle;

  // Design under proof; every port has its namesake here
  pxo_ctl u_ctl (.*);

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Remember the APB request of the last cycle
  logic                  psel_q;
  logic                  penable_q;
  logic                  pwrite_q;
  logic [APB_ADDR_W-1:0] paddr_q;
  logic [APB_DATA_W-1:0] pwdata_q;
  logic [           3:0] pstrb_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      psel_q    <= 1'b0;
      penable_q <= 1'b0;
      pwrite_q  <= 1'b0;
      paddr_q   <= '0;
      pwdata_q  <= '0;
      pstrb_q   <= '0;
    end else begin
      psel_q    <= psel;
      penable_q <= penable;
      pwrite_q  <= pwrite;
      paddr_q   <= paddr;
      pwdata_q  <= pwdata;
      pstrb_q   <= pstrb;
    end
  end

  // Environment: APB4 master, statistics aborted only during a soft reset
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
    assume (rst_n || !psel);

    // Setup then access, request held through the access
    assume (!penable || psel);
    assume (!penable || (psel_q && !penable_q));
    assume (!(psel_q && !penable_q) || (psel && penable));
    assume (!penable || ((pwrite == pwrite_q) && (paddr == paddr_q) && (pwdata == pwdata_q) &&
        (pstrb == pstrb_q)));

    assume (!(eq_ctl_stats_valid && eq_ctl_stats.aborted) || u_ctl.sr_busy);
  end

  // Reference: push count, and the oldest descriptor not yet written or discarded
  logic push;
  logic beat_fire;
  logic record_done;
  seq_t pushed_q;
  seq_t expect_q;

  assign push = psel && penable && pwrite && (paddr == REG_DESC_PUSH) && !pslverr;
  assign beat_fire = m_axi_wvalid && m_axi_wready;
  assign record_done = m_axi_bvalid && m_axi_bready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      expect_q <= '0;
    end else begin
      if (push) begin
        pushed_q <= pushed_q + 1'b1;
      end
      if (ctl_dp_clear) begin
        expect_q <= pushed_q;
      end else if (record_done) begin
        expect_q <= expect_q + 1'b1;
      end
    end
  end

  // Count the data beats of the burst in progress
  logic [BEAT_W-1:0] beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q <= '0;
    end else if (beat_fire) begin
      beat_q <= m_axi_wlast ? '0 : beat_q + 1'b1;
    end
  end

  // Read record fields at their place in the beat
  comp_rec_t beat_view;

  assign beat_view = comp_rec_t'({REC_BEATS{m_axi_wdata}});

  // FIFO state of the queue, the retire order and the completion records
  logic          [QUEUE_CNT_W-1:0] queue_count;
  logic          [      PTR_W-1:0] queue_rd;
  logic          [      PTR_W-1:0] queue_wr;
  logic          [        PTR_W:0] order_count;
  logic          [      PTR_W-1:0] order_rd;
  logic          [      PTR_W-1:0] order_wr;
  logic          [ COMP_CNT_W-1:0] comp_count;
  logic          [      PTR_W-1:0] comp_rd;
  logic          [      PTR_W-1:0] comp_wr;
  logic          [     HELD_W-1:0] held;
  queue_store_t  [      DEPTH-1:0] queue_mem;
  retire_entry_t [      DEPTH-1:0] order_mem;
  comp_entry_t   [      DEPTH-1:0] comp_mem;
  seq_t                            next_seq;

  assign queue_count = u_ctl.u_queue.u_fifo.count_q;
  assign queue_rd = u_ctl.u_queue.u_fifo.read_ptr_q;
  assign queue_wr = u_ctl.u_queue.u_fifo.write_ptr_q;
  assign queue_mem = u_ctl.u_queue.u_fifo.mem_q;
  assign order_count = u_ctl.u_retire.u_order_fifo.count_q;
  assign order_rd = u_ctl.u_retire.u_order_fifo.read_ptr_q;
  assign order_wr = u_ctl.u_retire.u_order_fifo.write_ptr_q;
  assign order_mem = u_ctl.u_retire.u_order_fifo.mem_q;
  assign comp_count = u_ctl.u_retire.u_comp_fifo.count_q;
  assign comp_rd = u_ctl.u_retire.u_comp_fifo.read_ptr_q;
  assign comp_wr = u_ctl.u_retire.u_comp_fifo.write_ptr_q;
  assign comp_mem = u_ctl.u_retire.u_comp_fifo.mem_q;
  assign held = HELD_W'(queue_count) + HELD_W'(order_count) + HELD_W'(comp_count);
  assign next_seq = u_ctl.u_queue.next_seq_q;

  // Follow one descriptor, picked freely at its push, through the three FIFOs
  typedef enum logic [2:0] {
    WATCH_NONE  = 3'd0,
    WATCH_QUEUE = 3'd1,
    WATCH_ORDER = 3'd2,
    WATCH_COMP  = 3'd3,
    WATCH_DONE  = 3'd4
  } watch_e;

  watch_e             watch_q;
  logic   [PTR_W-1:0] watch_index_q;
  logic   [      7:0] watch_tag_q;
  logic               watch_late_q;
  logic               head_leave;

  assign head_leave = u_ctl.queue_dispatch || u_ctl.queue_late;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      watch_q       <= WATCH_NONE;
      watch_index_q <= '0;
      watch_tag_q   <= '0;
      watch_late_q  <= 1'b0;
    end else if (ctl_dp_clear) begin
      watch_q <= WATCH_NONE;
    end else begin
      case (watch_q)
        WATCH_NONE: begin
          if (push && watch_pick) begin
            watch_q       <= WATCH_QUEUE;
            watch_index_q <= queue_wr;
            watch_tag_q   <= u_ctl.regs_staged_desc.slot.tag;
          end
        end
        WATCH_QUEUE: begin
          if (head_leave && (watch_index_q == queue_rd)) begin
            watch_q       <= WATCH_ORDER;
            watch_index_q <= order_wr;
            watch_late_q  <= u_ctl.queue_late;
          end
        end
        WATCH_ORDER: begin
          if (u_ctl.u_retire.order_pop && (watch_index_q == order_rd)) begin
            watch_q       <= WATCH_COMP;
            watch_index_q <= comp_wr;
          end
        end
        WATCH_COMP: begin
          if (record_done && (watch_index_q == comp_rd)) begin
            watch_q <= WATCH_DONE;
          end
        end
        default: begin
        end
      endcase
    end
  end

  // Records leave in push order, each with the next sequence number
  always_comb begin
    f_record_order :
    assert (!rst_n || !beat_fire || (beat_q != BEAT_W'(SEQ_BEAT)) || (beat_view.seq == expect_q));
  end

  // The watched descriptor's record keeps its tag, and is LATE exactly when it was retired LATE
  logic watch_sending;

  assign watch_sending = (watch_q == WATCH_COMP) && (watch_index_q == comp_rd);

  always_comb begin
    f_record_late :
    assert (!rst_n || !beat_fire || (beat_q != '0) || !watch_sending ||
        ((beat_view.status == ST_LATE) == watch_late_q));
    f_record_tag :
    assert (!rst_n || !beat_fire || (beat_q != '0) || !watch_sending ||
        (beat_view.tag == watch_tag_q));
  end

  // Reach a LATE record and a dispatched slot's record, and a record after a soft reset
  logic sr_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sr_seen_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      sr_seen_q <= 1'b1;
    end
  end

  always_comb begin
    c_record_late : cover (rst_n && beat_fire && (beat_q == '0) && watch_sending && watch_late_q);
    c_record_slot : cover (rst_n && beat_fire && (beat_q == '0) && watch_sending && !watch_late_q);
    c_record_after_clear : cover (rst_n && record_done && sr_seen_q);
  end

  // Nothing is lost or duplicated: every descriptor pushed and not yet written is held once.
  // The lemma_ assertions from here on are invariants that make the properties inductive, and
  // they are proved like the properties.

  always_comb begin
    lemma_apb_request :
    assert (!rst_n || !penable || ((u_ctl.u_regs.apb_addr_q == paddr) &&
        (u_ctl.u_regs.apb_wdata_q == pwdata[15:0]) && (u_ctl.u_regs.apb_strb_q == pstrb)));
    lemma_push_seq : assert (!rst_n || (next_seq == pushed_q));
    f_held_count : assert (!rst_n || (expect_q == next_seq - seq_t'(held)));
  end

  // Follow the oldest entry of the queue and of the retire FIFO
  seq_t queue_head_q;
  seq_t order_head_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_head_q <= '0;
      order_head_q <= '0;
    end else if (ctl_dp_clear) begin
      queue_head_q <= pushed_q;
      order_head_q <= pushed_q;
    end else begin
      if (head_leave) begin
        queue_head_q <= queue_head_q + 1'b1;
      end
      if (u_ctl.u_retire.order_pop) begin
        order_head_q <= order_head_q + 1'b1;
      end
    end
  end

  // The FIFOs follow one another without a gap
  always_comb begin
    lemma_queue_fill :
    assert (!rst_n || ((queue_count <= QUEUE_CNT_W'(DEPTH)) &&
        (queue_wr == queue_rd + PTR_W'(queue_count)) &&
        (next_seq == queue_head_q + seq_t'(queue_count))));
    lemma_order_fill :
    assert (!rst_n || ((order_count <= (PTR_W + 1)'(DEPTH)) &&
        (order_wr == order_rd + PTR_W'(order_count)) &&
        (queue_head_q == order_head_q + seq_t'(order_count))));
    lemma_comp_fill :
    assert (!rst_n || ((comp_count <= COMP_CNT_W'(DEPTH)) &&
        (comp_wr == comp_rd + PTR_W'(comp_count)) &&
        (order_head_q == expect_q + seq_t'(comp_count))));
  end

  // Each held entry carries the sequence number of its place
  for (genvar entry = 0; entry < DEPTH; entry++) begin : g_entry
    localparam logic [PTR_W-1:0] ENTRY = PTR_W'(entry);
    localparam logic [PTR_W-1:0] NEXT = PTR_W'(entry + 1);

    logic       [PTR_W-1:0] queue_offset;
    logic       [PTR_W-1:0] order_offset;
    logic       [PTR_W-1:0] comp_offset;
    logic                   queue_used;
    logic                   order_used;
    logic                   comp_used;
    logic                   queue_pair;
    logic                   order_pair;
    logic                   comp_pair;
    seq_t                   queue_seq;
    seq_t                   order_seq;
    seq_t                   comp_seq;
    slot_desc_t             queue_desc;

    assign queue_offset = ENTRY - queue_rd;
    assign order_offset = ENTRY - order_rd;
    assign comp_offset = ENTRY - comp_rd;
    assign queue_used = QUEUE_CNT_W'(queue_offset) < queue_count;
    assign order_used = (PTR_W + 1)'(order_offset) < order_count;
    assign comp_used = COMP_CNT_W'(comp_offset) < comp_count;
    assign queue_pair = (QUEUE_CNT_W'(queue_offset) + 1'b1) < queue_count;
    assign order_pair = ((PTR_W + 1)'(order_offset) + 1'b1) < order_count;
    assign comp_pair = (COMP_CNT_W'(comp_offset) + 1'b1) < comp_count;
    assign queue_seq = queue_mem[entry].seq;
    assign order_seq = order_mem[entry].seq;
    assign comp_seq = comp_mem[entry].seq;
    assign queue_desc = pxo_ctl_desc_unpack(queue_mem[entry].desc);

    // Heads, tails and neighbours
    always_comb begin
      lemma_queue_seq :
      assert (!rst_n || !queue_used ||
          (((queue_offset != '0) || (queue_seq == queue_head_q)) &&
          ((ENTRY != queue_wr - 1'b1) || (queue_seq == next_seq - 1'b1)) &&
          (!queue_pair || (queue_mem[NEXT].seq == queue_seq + 1'b1))));
      lemma_order_seq :
      assert (!rst_n || !order_used ||
          (((order_offset != '0) || (order_seq == order_head_q)) &&
          ((ENTRY != order_wr - 1'b1) || (order_seq == queue_head_q - 1'b1)) &&
          (!order_pair || (order_mem[NEXT].seq == order_seq + 1'b1))));
      lemma_comp_seq :
      assert (!rst_n || !comp_used ||
          (((comp_offset != '0) || (comp_seq == expect_q)) &&
          ((ENTRY != comp_wr - 1'b1) || (comp_seq == order_head_q - 1'b1)) &&
          (!comp_pair || (comp_mem[NEXT].seq == comp_seq + 1'b1))));
    end

    // The watched descriptor keeps its place, its tag and its LATE decision
    always_comb begin
      lemma_queue_watch :
      assert (!rst_n || (watch_q != WATCH_QUEUE) || (watch_index_q != ENTRY) ||
          (queue_used && (queue_desc.slot.tag == watch_tag_q)));
      lemma_order_watch :
      assert (!rst_n || (watch_q != WATCH_ORDER) || (watch_index_q != ENTRY) ||
          (order_used && (order_mem[entry].tag == watch_tag_q) &&
          (order_mem[entry].late == watch_late_q)));
      lemma_comp_watch :
      assert (!rst_n || (watch_q != WATCH_COMP) || (watch_index_q != ENTRY) ||
          (comp_used && (comp_mem[entry].tag == watch_tag_q) &&
          ((comp_mem[entry].status == ST_LATE) == watch_late_q)));
    end
  end

  // The master is idle, sending or waiting for the response
  logic [1:0] burst_state;

  assign burst_state = u_ctl.u_axi.state_q;

  always_comb begin
    lemma_burst_state :
    assert (!rst_n ||
        ((burst_state == 2'd0) && !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready) ||
        ((burst_state == 2'd1) && !m_axi_bready && (m_axi_awvalid || m_axi_wvalid)) ||
        ((burst_state == 2'd2) && m_axi_bready && !m_axi_awvalid && !m_axi_wvalid));
  end

  // The burst in progress sends the head of the completion FIFO
  always_comb begin
    lemma_burst_head : assert (!rst_n || u_ctl.axi_idle || (comp_count != '0));
  end
  always_comb begin
    lemma_burst_data :
    assert (!rst_n || !m_axi_wvalid ||
        ((m_axi_wdata == u_ctl.u_axi.record_beats[u_ctl.u_axi.beat_q]) &&
        (u_ctl.u_axi.beat_q == beat_q) && (m_axi_wlast == (beat_q == BEAT_LAST))));
  end
  always_comb begin
    lemma_burst_idle : assert (!rst_n || m_axi_wvalid || (beat_q == '0));
  end

endmodule
