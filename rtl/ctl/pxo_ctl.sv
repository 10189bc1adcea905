// Control unit

module pxo_ctl
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    // AXI4 write master for completion records
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready,
    input  logic [  AXI_ID_W-1:0] m_axi_bid,
    input  logic [           1:0] m_axi_bresp,

    output logic irq,

    // Configuration and datapath control
    output logic            ctl_dp_enable,
    output logic            ctl_dp_clear,
    output carrier_cfg_t    ctl_carrier_cfg,
    output ingress_cfg_t    ctl_ingress_cfg,
    output fram_cfg_t       ctl_fram_cfg,
    output be_cfg_t         ctl_be_cfg,
    output logic            ctl_fram_slip_advance,
    output logic            ctl_fram_slip_retard,
    output abs_slot_t       ctl_fram_abs_slot,
    output logic            ctl_reb_claim_valid,
    output reb_claim_t      ctl_reb_claim,
    output logic            ctl_reb_flush,
    output inflight_table_t ctl_be_table,
    output logic            ctl_eq_abort,
    output logic            ctl_eq_stats_ready,

    // Events and status from the datapath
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

    // Unit register windows
    output win_req_t [N_WIN-1:0] ctl_win_req,
    input  win_rsp_t [N_WIN-1:0] win_ctl_rsp,

    // Cell search
    output logic      ctl_srch_idle,
    input  logic      srch_ctl_busy,
    input  logic      srch_ctl_done,
    input  logic      srch_ctl_slot_valid,
    input  abs_slot_t srch_ctl_slot
);

  import pxo_ctl_pkg::*;

  // Internal connections
  slot_desc_t                      regs_staged_desc;
  carrier_cfg_t                    regs_carrier_cfg;
  logic                            regs_queue_push;
  abs_slot_t                       regs_cur_slot;
  logic                            regs_slot_valid;
  logic          [            1:0] regs_ring_clean;
  logic          [ AXI_ADDR_W-1:0] regs_ring_base;
  ring_idx_t                       regs_ring_size;
  ring_idx_t                       regs_ring_wptr;
  ring_idx_t                       regs_ring_rptr;
  logic                            regs_sr_start;
  logic                            chk_desc_ok;
  logic          [      N_SYM-1:0] chk_eq_mask;
  logic          [      N_SYM-1:0] chk_dmrs_first;
  logic                            queue_dispatch;
  logic                            queue_late;
  slot_desc_t                      queue_head_desc;
  seq_t                            queue_head_seq;
  logic          [      N_SYM-1:0] queue_head_eq_mask;
  logic          [QUEUE_CNT_W-1:0] queue_count;
  seq_t                            queue_next_seq;
  logic                            inflight_free_overrun;
  logic                            inflight_free_input_error;
  logic          [    CLAMP_W-1:0] inflight_free_clamp_count;
  trk_stats_t                      inflight_free_trk_stats;
  inflight_idx_t                   retire_inflight_idx;
  logic          [   INFLIGHT_W:0] inflight_count;
  logic                            inflight_full;
  logic                            retire_inflight_free;
  logic                            retire_axi_valid;
  comp_rec_t                       retire_axi_record;
  logic          [ COMP_CNT_W-1:0] retire_comp_count;
  logic                            retire_queue_full;
  logic                            retire_overrun;
  logic                            axi_retire_done;
  logic                            axi_regs_error;
  logic          [ AXI_ADDR_W-1:0] axi_regs_addr;
  logic                            axi_idle;
  logic                            sr_busy;
  logic                            sr_done;

  // The protection type and the response ID carry no information here
  logic                            unused_inputs;

  assign unused_inputs = ^{pprot, m_axi_bid};

  // A search may start only with no descriptor and no slot in flight and no soft reset
  assign ctl_srch_idle = (queue_count == '0) && (inflight_count == '0) && !sr_busy;

  // The search's own slot alignment. The later loads of a SRCH_FRAME write come without
  // srch_ctl_done and renumber like an ABS_SLOT write.
  logic srch_slot_align;

  assign srch_slot_align = srch_ctl_slot_valid && srch_ctl_done;

  // Flush the buffer's bookkeeping after the alignment
  logic reb_flush_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reb_flush_q <= 1'b0;
    end else begin
      reb_flush_q <= srch_slot_align;
    end
  end

  assign ctl_reb_flush = reb_flush_q;

  // Registers
  pxo_ctl_regs u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .regs_dp_enable        (ctl_dp_enable),
      .regs_carrier_cfg      (regs_carrier_cfg),
      .regs_ingress_cfg      (ctl_ingress_cfg),
      .regs_fram_cfg         (ctl_fram_cfg),
      .regs_be_cfg           (ctl_be_cfg),
      .regs_staged_desc      (regs_staged_desc),
      .chk_regs_desc_ok      (chk_desc_ok),
      .queue_regs_count      (queue_count),
      .queue_regs_next_seq   (queue_next_seq),
      .regs_queue_push       (regs_queue_push),
      .fram_ctl_slot_start   (fram_ctl_slot_start),
      .fram_ctl_slip_done    (fram_ctl_slip_done),
      .fram_ctl_busy         (fram_ctl_busy),
      .fft_ctl_busy          (fft_ctl_busy),
      .regs_cur_slot         (regs_cur_slot),
      .regs_slot_valid       (regs_slot_valid),
      .regs_ring_clean       (regs_ring_clean),
      .regs_slip_advance     (ctl_fram_slip_advance),
      .regs_slip_retard      (ctl_fram_slip_retard),
      .regs_ring_base        (regs_ring_base),
      .regs_ring_size        (regs_ring_size),
      .regs_ring_wptr        (regs_ring_wptr),
      .regs_ring_rptr        (regs_ring_rptr),
      .axi_regs_done         (axi_retire_done),
      .axi_regs_error        (axi_regs_error),
      .axi_regs_addr         (axi_regs_addr),
      .inflight_regs_count   (inflight_count),
      .retire_regs_comp_count(retire_comp_count),
      .queue_regs_late       (queue_late),
      .retire_regs_overrun   (retire_overrun),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost),
      .reb_ctl_overrun       (reb_ctl_overrun),
      .sr_regs_busy          (sr_busy),
      .sr_regs_done          (sr_done),
      .sr_regs_clear         (ctl_dp_clear),
      .regs_sr_start         (regs_sr_start),
      .chest_ctl_meas_valid  (chest_ctl_meas_valid),
      .chest_ctl_meas        (chest_ctl_meas),
      .chest_ctl_meas_slot   (ctl_be_table[chest_ctl_meas.idx].desc.slot.abs_slot),
      .regs_win_req          (ctl_win_req),
      .win_regs_rsp          (win_ctl_rsp),
      .trk_ctl_fll_on        (trk_ctl_fll_on),
      .trk_ctl_dll_on        (trk_ctl_dll_on),
      .trk_ctl_drift         (trk_ctl_drift),
      .srch_ctl_busy         (srch_ctl_busy),
      .srch_ctl_done         (srch_ctl_done),
      .srch_ctl_slot_valid   (srch_ctl_slot_valid),
      .srch_ctl_slot         (srch_ctl_slot),
      .srch_slot_align       (srch_slot_align),
      .irq                   (irq)
  );

  assign ctl_carrier_cfg   = regs_carrier_cfg;
  assign ctl_fram_abs_slot = regs_cur_slot;

  // Descriptor checks
  pxo_ctl_desc_chk u_desc_chk (
      .clk               (clk),
      .rst_n             (rst_n),
      .regs_abs_slot     (regs_staged_desc.slot.abs_slot),
      .regs_rb_start     (regs_staged_desc.alloc.rb_start),
      .regs_rb_count     (regs_staged_desc.alloc.rb_count),
      .regs_sym_start    (regs_staged_desc.mode.sym_start),
      .regs_sym_count    (regs_staged_desc.mode.sym_count),
      .regs_layers       (regs_staged_desc.mode.layers),
      .regs_dmrs_type    (regs_staged_desc.mode.dmrs_type),
      .regs_dmrs_double  (regs_staged_desc.mode.dmrs_double),
      .regs_cdm_no_data  (regs_staged_desc.mode.cdm_no_data),
      .regs_dmrs_sym_mask(regs_staged_desc.masks.dmrs_sym_mask),
      .regs_port         (regs_staged_desc.dmrs.port),
      .regs_ref_rb       (regs_staged_desc.dmrs_ref.ref_rb),
      .regs_prg_size     (regs_staged_desc.mode.prg_size),
      .regs_n_rb         (regs_carrier_cfg.n_rb),
      .chk_desc_ok       (chk_desc_ok),
      .chk_eq_mask       (chk_eq_mask),
      .chk_dmrs_first    (chk_dmrs_first)
  );

  // Queue and dispatch
  pxo_ctl_queue u_queue (
      .clk                (clk),
      .rst_n              (rst_n),
      .sr_queue_clear     (ctl_dp_clear),
      .regs_queue_push    (regs_queue_push),
      .regs_staged_desc   (regs_staged_desc),
      .chk_eq_mask        (chk_eq_mask),
      .chk_dmrs_first     (chk_dmrs_first),
      .regs_cur_slot      (regs_cur_slot),
      .regs_slot_valid    (regs_slot_valid),
      .regs_ring_clean    (regs_ring_clean),
      .sr_queue_busy      (sr_busy),
      .retire_queue_full  (retire_queue_full),
      .inflight_queue_full(inflight_full),
      .reb_sym_table      (reb_sym_table),
      .queue_dispatch     (queue_dispatch),
      .queue_late         (queue_late),
      .queue_head_desc    (queue_head_desc),
      .queue_head_seq     (queue_head_seq),
      .queue_head_eq_mask (queue_head_eq_mask),
      .queue_count        (queue_count),
      .queue_next_seq     (queue_next_seq)
  );

  // In-flight table
  pxo_ctl_inflight u_inflight (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sr_inflight_clear        (ctl_dp_clear),
      .queue_dispatch           (queue_dispatch),
      .queue_head_desc          (queue_head_desc),
      .queue_head_eq_mask       (queue_head_eq_mask),
      .trk_ctl_stats            (trk_ctl_stats),
      .be_drift                 (ctl_be_cfg.drift),
      .retire_inflight_free     (retire_inflight_free),
      .retire_inflight_idx      (retire_inflight_idx),
      .ingress_ctl_drop         (ingress_ctl_drop),
      .reb_ctl_overrun          (reb_ctl_overrun),
      .mmse_ctl_clamp           (mmse_ctl_clamp),
      .mmse_ctl_clamp_idx       (mmse_ctl_clamp_idx),
      .ctl_be_table             (ctl_be_table),
      .ctl_reb_claim_valid      (ctl_reb_claim_valid),
      .ctl_reb_claim            (ctl_reb_claim),
      .inflight_free_overrun    (inflight_free_overrun),
      .inflight_free_input_error(inflight_free_input_error),
      .inflight_free_clamp_count(inflight_free_clamp_count),
      .inflight_free_trk_stats  (inflight_free_trk_stats),
      .inflight_count           (inflight_count),
      .inflight_full            (inflight_full)
  );

  // Retire order and completion FIFO
  pxo_ctl_retire u_retire (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .sr_retire_clear          (ctl_dp_clear),
      .sr_retire_busy           (sr_busy),
      .queue_dispatch           (queue_dispatch),
      .queue_late               (queue_late),
      .queue_head_seq           (queue_head_seq),
      .queue_head_tag           (queue_head_desc.slot.tag),
      .queue_head_abs_slot      (queue_head_desc.slot.abs_slot),
      .queue_head_layers        (queue_head_desc.mode.layers),
      .eq_ctl_stats_valid       (eq_ctl_stats_valid),
      .eq_ctl_stats             (eq_ctl_stats),
      .ctl_eq_stats_ready       (ctl_eq_stats_ready),
      .inflight_free_overrun    (inflight_free_overrun),
      .inflight_free_input_error(inflight_free_input_error),
      .inflight_free_clamp_count(inflight_free_clamp_count),
      .inflight_free_trk_stats  (inflight_free_trk_stats),
      .retire_inflight_free     (retire_inflight_free),
      .retire_inflight_idx      (retire_inflight_idx),
      .axi_retire_done          (axi_retire_done),
      .retire_axi_valid         (retire_axi_valid),
      .retire_axi_record        (retire_axi_record),
      .retire_comp_count        (retire_comp_count),
      .retire_queue_full        (retire_queue_full),
      .retire_overrun           (retire_overrun)
  );

  // Completion record master
  pxo_ctl_axi u_axi (
      .clk              (clk),
      .rst_n            (rst_n),
      .sr_axi_busy      (sr_busy),
      .retire_axi_valid (retire_axi_valid),
      .retire_axi_record(retire_axi_record),
      .axi_retire_done  (axi_retire_done),
      .regs_ring_base   (regs_ring_base),
      .regs_ring_size   (regs_ring_size),
      .regs_ring_wptr   (regs_ring_wptr),
      .regs_ring_rptr   (regs_ring_rptr),
      .axi_regs_error   (axi_regs_error),
      .axi_regs_addr    (axi_regs_addr),
      .axi_idle         (axi_idle),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awid       (m_axi_awid),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awlock     (m_axi_awlock),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awqos      (m_axi_awqos),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .m_axi_bresp      (m_axi_bresp)
  );

  // Soft reset
  pxo_ctl_sr u_sr (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_sr_start    (regs_sr_start),
      .eq_ctl_abort_done(eq_ctl_abort_done),
      .axi_idle         (axi_idle),
      .sr_busy          (sr_busy),
      .sr_done          (sr_done),
      .ctl_eq_abort     (ctl_eq_abort),
      .ctl_dp_clear     (ctl_dp_clear)
  );

endmodule
