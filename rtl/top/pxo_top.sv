// Proximate-OFDM top level

module pxo_top
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [N_ANT-1:0]                 s_axis_ant_tvalid,
    output logic [N_ANT-1:0]                 s_axis_ant_tready,
    input  logic [N_ANT-1:0][2*SAMPLE_W-1:0] s_axis_ant_tdata,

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

    output logic                    m_axis_llr_tvalid,
    input  logic                    m_axis_llr_tready,
    output logic [  LLR_DATA_W-1:0] m_axis_llr_tdata,
    output logic [LLR_PER_BEAT-1:0] m_axis_llr_tkeep,
    output logic                    m_axis_llr_tlast,
    output logic [ LLR_TUSER_W-1:0] m_axis_llr_tuser,

    output logic irq
);

  localparam int unsigned RST_SYNC_STAGES = 2;

  logic                              rst_sync_n;

  // Control and configuration
  logic                              ctl_dp_enable;
  logic                              ctl_dp_clear;
  carrier_cfg_t                      ctl_carrier_cfg;
  ingress_cfg_t                      ctl_ingress_cfg;
  fram_cfg_t                         ctl_fram_cfg;
  be_cfg_t                           ctl_be_cfg;
  logic                              ctl_fram_slip_advance;
  logic                              ctl_fram_slip_retard;
  abs_slot_t                         ctl_fram_abs_slot;
  logic                              ctl_reb_claim_valid;
  reb_claim_t                        ctl_reb_claim;
  logic                              ctl_reb_flush;
  inflight_table_t                   ctl_be_table;
  logic                              ctl_eq_abort;
  logic                              ctl_eq_stats_ready;

  // Cell search
  logic                              ctl_srch_idle;
  logic                              srch_ctl_busy;
  logic                              srch_ctl_done;
  logic                              srch_ctl_slot_valid;
  abs_slot_t                         srch_ctl_slot;
  logic                              srch_pss_run;
  pss_cfg_t                          srch_pss_cfg;
  logic                              srch_pss_accept;
  logic             [           1:0] srch_pss_accept_id;
  srch_excl_t                        srch_pss_excl;
  logic                              pss_srch_start_valid;
  vec_idx_t                          pss_srch_start;
  logic                              pss_srch_tick_valid;
  pss_tick_t                         pss_srch_tick;
  logic                              pss_srch_det_valid;
  pss_det_t                          pss_srch_det;
  logic                              pss_srch_rate_error;
  logic                              srch_trk_acq_valid;
  srch_acq_t                         srch_trk_acq;
  logic                              srch_trk_regrid_valid;
  grid_load_t                        srch_trk_regrid;
  logic                              srch_trk_align_valid;
  srch_align_t                       srch_trk_align;
  logic                              srch_trk_unshift;
  logic                              srch_trk_hold;
  logic                              trk_srch_load_open;
  logic                              trk_srch_unshift_valid;
  vec_idx_t                          trk_srch_unshift_at;
  logic                              srch_dmrs_rd_valid;
  reb_pos_t                          srch_dmrs_rd_pos;
  logic             [      SC_W-1:0] srch_dmrs_rd_sc;
  logic                              dmrs_srch_rd_ready;
  logic                              dmrs_srch_rd_valid;
  logic             [REB_RD_LAT-1:0] srch_rd_own_q;
  logic                              srch_fram_sym_valid;
  fram_sym_start_t                   srch_fram_sym;


  // Front end
  logic                              ingress_fram_valid;
  ant_vec_t                          ingress_fram_vec;
  logic             [     N_ANT-1:0] ingress_ctl_drop;
  logic                              ingress_ctl_align_lost;

  logic                              fram_ctl_slot_start;
  logic                              fram_ctl_slip_done;
  logic                              fram_ctl_busy;
  logic                              fft_ctl_busy;
  logic                              fram_trk_sym_valid;
  fram_sym_start_t                   fram_trk_sym;
  logic                              fram_fft_valid;
  fram_fft_beat_t                    fram_fft_beat;
  fram_sym_meta_t                    fram_fft_meta;

  logic                              fft_reb_valid;
  fft_reb_beat_t                     fft_reb_beat;
  logic                              fft_reb_done_valid;
  fft_reb_done_t                     fft_reb_done;

  // Resource-element buffer
  reb_sym_table_t                    reb_sym_table;
  reb_overrun_vec_t                  reb_ctl_overrun;

  logic                              dmrs_reb_rd_valid;
  reb_pos_t                          dmrs_reb_rd_pos;
  logic             [      SC_W-1:0] dmrs_reb_rd_sc;
  logic                              reb_dmrs_rd_ready;
  logic                              reb_dmrs_rd_valid;
  re_vec_t                           reb_dmrs_rd_data;
  logic                              dmrs_port_rd_valid;
  reb_pos_t                          dmrs_port_rd_pos;
  logic             [      SC_W-1:0] dmrs_port_rd_sc;
  logic                              dmrs_port_rd_ready;
  logic                              dmrs_port_rd_data_valid;
  logic                              dmrs_reb_release;
  reb_pos_t                          dmrs_reb_release_pos;
  inflight_idx_t                     dmrs_reb_release_idx;

  logic                              eq_reb_rd_valid;
  reb_pos_t                          eq_reb_rd_pos;
  logic             [      SC_W-1:0] eq_reb_rd_sc;
  logic                              reb_eq_rd_ready;
  logic                              reb_eq_rd_valid;
  re_vec_t                           reb_eq_rd_data;
  logic                              eq_reb_release;
  reb_pos_t                          eq_reb_release_pos;
  inflight_idx_t                     eq_reb_release_idx;

  // Back end
  logic                              dmrs_chest_valid;
  logic                              dmrs_chest_ready;
  dmrs_chest_beat_t                  dmrs_chest_beat;

  logic                              chest_mmse_valid;
  logic                              chest_mmse_ready;
  chest_set_t                        chest_mmse_set;
  logic                              chest_ctl_meas_valid;
  chest_meas_t                       chest_ctl_meas;
  logic                              chest_trk_meas_valid;
  chest_meas_t                       chest_trk_meas;
  win_rsp_t                          trk_win_rsp;
  logic                              trk_ingress_nco_valid;
  nco_load_t                         trk_ingress_nco;
  logic                              trk_ingress_nco_own;
  logic                              trk_fram_grid_valid;
  grid_load_t                        trk_fram_grid;
  logic                              trk_fram_slip_advance;
  logic                              trk_fram_slip_retard;
  trk_stats_t                        trk_ctl_stats;
  logic             [          15:0] trk_ctl_drift;
  logic                              trk_ctl_fll_on;
  logic                              trk_ctl_dll_on;

  wbuf_stamp_t      [           1:0] mmse_eq_stamp;
  logic                              eq_mmse_release;
  logic                              eq_mmse_release_half;
  logic                              eq_mmse_rd_valid;
  logic                              eq_mmse_rd_half;
  logic             [      SC_W-1:0] eq_mmse_rd_sc;
  logic                              mmse_eq_rd_ready;
  logic                              mmse_eq_rd_valid;
  wset_t                             mmse_eq_rd_wset;
  logic                              mmse_ctl_clamp;
  inflight_idx_t                     mmse_ctl_clamp_idx;

  logic                              eq_ctl_stats_valid;
  eq_slot_stats_t                    eq_ctl_stats;
  logic                              eq_ctl_abort_done;

  // Unit register windows
  win_req_t         [     N_WIN-1:0] ctl_win_req;
  win_rsp_t         [     N_WIN-1:0] win_ctl_rsp;

  // Synchronize reset release
  pxo_rst_sync #(
      .STAGES(RST_SYNC_STAGES)
  ) u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // Registers, queue and completion records
  pxo_ctl u_ctl (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .paddr                 (paddr),
      .psel                  (psel),
      .penable               (penable),
      .pwrite                (pwrite),
      .pwdata                (pwdata),
      .pstrb                 (pstrb),
      .pprot                 (pprot),
      .prdata                (prdata),
      .pready                (pready),
      .pslverr               (pslverr),
      .m_axi_awvalid         (m_axi_awvalid),
      .m_axi_awready         (m_axi_awready),
      .m_axi_awaddr          (m_axi_awaddr),
      .m_axi_awid            (m_axi_awid),
      .m_axi_awlen           (m_axi_awlen),
      .m_axi_awsize          (m_axi_awsize),
      .m_axi_awburst         (m_axi_awburst),
      .m_axi_awlock          (m_axi_awlock),
      .m_axi_awcache         (m_axi_awcache),
      .m_axi_awprot          (m_axi_awprot),
      .m_axi_awqos           (m_axi_awqos),
      .m_axi_wvalid          (m_axi_wvalid),
      .m_axi_wready          (m_axi_wready),
      .m_axi_wdata           (m_axi_wdata),
      .m_axi_wstrb           (m_axi_wstrb),
      .m_axi_wlast           (m_axi_wlast),
      .m_axi_bvalid          (m_axi_bvalid),
      .m_axi_bready          (m_axi_bready),
      .m_axi_bid             (m_axi_bid),
      .m_axi_bresp           (m_axi_bresp),
      .irq                   (irq),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_carrier_cfg       (ctl_carrier_cfg),
      .ctl_ingress_cfg       (ctl_ingress_cfg),
      .ctl_fram_cfg          (ctl_fram_cfg),
      .ctl_be_cfg            (ctl_be_cfg),
      .ctl_fram_slip_advance (ctl_fram_slip_advance),
      .ctl_fram_slip_retard  (ctl_fram_slip_retard),
      .ctl_fram_abs_slot     (ctl_fram_abs_slot),
      .ctl_reb_claim_valid   (ctl_reb_claim_valid),
      .ctl_reb_claim         (ctl_reb_claim),
      .ctl_reb_flush         (ctl_reb_flush),
      .ctl_be_table          (ctl_be_table),
      .ctl_eq_abort          (ctl_eq_abort),
      .ctl_eq_stats_ready    (ctl_eq_stats_ready),
      .fram_ctl_slot_start   (fram_ctl_slot_start),
      .fram_ctl_slip_done    (fram_ctl_slip_done),
      .fram_ctl_busy         (fram_ctl_busy),
      .fft_ctl_busy          (fft_ctl_busy),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost),
      .reb_sym_table         (reb_sym_table),
      .reb_ctl_overrun       (reb_ctl_overrun),
      .mmse_ctl_clamp        (mmse_ctl_clamp),
      .mmse_ctl_clamp_idx    (mmse_ctl_clamp_idx),
      .eq_ctl_stats_valid    (eq_ctl_stats_valid),
      .eq_ctl_stats          (eq_ctl_stats),
      .eq_ctl_abort_done     (eq_ctl_abort_done),
      .chest_ctl_meas_valid  (chest_ctl_meas_valid),
      .chest_ctl_meas        (chest_ctl_meas),
      .trk_ctl_stats         (trk_ctl_stats),
      .trk_ctl_drift         (trk_ctl_drift),
      .trk_ctl_fll_on        (trk_ctl_fll_on),
      .trk_ctl_dll_on        (trk_ctl_dll_on),
      .ctl_win_req           (ctl_win_req),
      .win_ctl_rsp           (win_ctl_rsp),
      .ctl_srch_idle         (ctl_srch_idle),
      .srch_ctl_busy         (srch_ctl_busy),
      .srch_ctl_done         (srch_ctl_done),
      .srch_ctl_slot_valid   (srch_ctl_slot_valid),
      .srch_ctl_slot         (srch_ctl_slot)
  );

  // Channel-estimation register window
  pxo_chest_pkg::sel_cfg_t    regs_chest_sel;
  logic                       chest_regs_sel_valid;
  pxo_chest_pkg::sel_status_t chest_regs_sel;

  pxo_chest_regs u_chest_regs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_win_req         (ctl_win_req[WIN_CHEST]),
      .win_ctl_rsp         (win_ctl_rsp[WIN_CHEST]),
      .regs_chest_sel      (regs_chest_sel),
      .chest_regs_sel_valid(chest_regs_sel_valid),
      .chest_regs_sel      (chest_regs_sel)
  );

  // Cell search
  pxo_pss u_pss (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_enable       (ctl_dp_enable),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .ingress_fram_valid  (ingress_fram_valid),
      .ingress_fram_vec    (ingress_fram_vec),
      .srch_pss_run        (srch_pss_run),
      .srch_pss_cfg        (srch_pss_cfg),
      .srch_pss_accept     (srch_pss_accept),
      .srch_pss_accept_id  (srch_pss_accept_id),
      .srch_pss_excl       (srch_pss_excl),
      .pss_srch_start_valid(pss_srch_start_valid),
      .pss_srch_start      (pss_srch_start),
      .pss_srch_tick_valid (pss_srch_tick_valid),
      .pss_srch_tick       (pss_srch_tick),
      .pss_srch_det_valid  (pss_srch_det_valid),
      .pss_srch_det        (pss_srch_det),
      .pss_srch_rate_error (pss_srch_rate_error)
  );

  pxo_sss u_sss (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_carrier_cfg       (ctl_carrier_cfg),
      .ctl_fram_cfg          (ctl_fram_cfg),
      .ctl_win_req           (ctl_win_req[WIN_SRCH]),
      .ctl_srch_idle         (ctl_srch_idle),
      .win_ctl_rsp           (win_ctl_rsp[WIN_SRCH]),
      .srch_ctl_busy         (srch_ctl_busy),
      .srch_ctl_done         (srch_ctl_done),
      .srch_ctl_slot_valid   (srch_ctl_slot_valid),
      .srch_ctl_slot         (srch_ctl_slot),
      .srch_pss_run          (srch_pss_run),
      .srch_pss_cfg          (srch_pss_cfg),
      .srch_pss_accept       (srch_pss_accept),
      .srch_pss_accept_id    (srch_pss_accept_id),
      .srch_pss_excl         (srch_pss_excl),
      .pss_srch_start_valid  (pss_srch_start_valid),
      .pss_srch_start        (pss_srch_start),
      .pss_srch_tick_valid   (pss_srch_tick_valid),
      .pss_srch_tick         (pss_srch_tick),
      .pss_srch_det_valid    (pss_srch_det_valid),
      .pss_srch_det          (pss_srch_det),
      .pss_srch_rate_error   (pss_srch_rate_error),
      .srch_trk_acq_valid    (srch_trk_acq_valid),
      .srch_trk_acq          (srch_trk_acq),
      .srch_trk_regrid_valid (srch_trk_regrid_valid),
      .srch_trk_regrid       (srch_trk_regrid),
      .srch_trk_align_valid  (srch_trk_align_valid),
      .srch_trk_align        (srch_trk_align),
      .srch_trk_unshift      (srch_trk_unshift),
      .srch_trk_hold         (srch_trk_hold),
      .trk_srch_load_open    (trk_srch_load_open),
      .trk_srch_unshift_valid(trk_srch_unshift_valid),
      .trk_srch_unshift_at   (trk_srch_unshift_at),
      .fram_trk_sym_valid    (srch_fram_sym_valid),
      .fram_trk_sym          (srch_fram_sym),
      .fram_ctl_slot_start   (fram_ctl_slot_start),
      .reb_sym_table         (reb_sym_table),
      .srch_dmrs_rd_valid    (srch_dmrs_rd_valid),
      .srch_dmrs_rd_pos      (srch_dmrs_rd_pos),
      .srch_dmrs_rd_sc       (srch_dmrs_rd_sc),
      .dmrs_srch_rd_ready    (dmrs_srch_rd_ready),
      .dmrs_srch_rd_valid    (dmrs_srch_rd_valid),
      .dmrs_srch_rd_data     (reb_dmrs_rd_data)
  );

  // The search owns the DMRS read port of the REB while it runs, and its responses for
  // the REB read latency after that.
  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      srch_rd_own_q <= '0;
    end else begin
      srch_rd_own_q <= {srch_rd_own_q[REB_RD_LAT-2:0], srch_ctl_busy};
    end
  end

  assign dmrs_reb_rd_valid       = srch_ctl_busy ? srch_dmrs_rd_valid : dmrs_port_rd_valid;
  assign dmrs_reb_rd_pos         = srch_ctl_busy ? srch_dmrs_rd_pos : dmrs_port_rd_pos;
  assign dmrs_reb_rd_sc          = srch_ctl_busy ? srch_dmrs_rd_sc : dmrs_port_rd_sc;
  assign dmrs_srch_rd_ready      = srch_ctl_busy && reb_dmrs_rd_ready;
  assign dmrs_port_rd_ready      = !srch_ctl_busy && reb_dmrs_rd_ready;
  assign dmrs_srch_rd_valid      = srch_rd_own_q[REB_RD_LAT-1] && reb_dmrs_rd_valid;
  assign dmrs_port_rd_data_valid = !srch_rd_own_q[REB_RD_LAT-1] && reb_dmrs_rd_valid;

  // Tracking: acquisition loads and loops

  pxo_trk u_trk (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_carrier_cfg       (ctl_carrier_cfg),
      .ctl_ingress_cfg       (ctl_ingress_cfg),
      .ctl_fram_cfg          (ctl_fram_cfg),
      .ctl_be_table          (ctl_be_table),
      .ctl_win_req           (ctl_win_req[WIN_TRK]),
      .ingress_fram_valid    (ingress_fram_valid),
      .ingress_fram_vec      (ingress_fram_vec),
      .fram_trk_sym_valid    (fram_trk_sym_valid),
      .fram_trk_sym          (fram_trk_sym),
      .fram_ctl_slip_done    (fram_ctl_slip_done),
      .srch_pss_run          (srch_pss_run),
      .srch_trk_hold         (srch_trk_hold),
      .srch_trk_acq_valid    (srch_trk_acq_valid),
      .srch_trk_acq          (srch_trk_acq),
      .srch_trk_regrid_valid (srch_trk_regrid_valid),
      .srch_trk_regrid       (srch_trk_regrid),
      .srch_trk_align_valid  (srch_trk_align_valid),
      .srch_trk_align        (srch_trk_align),
      .srch_trk_unshift      (srch_trk_unshift),
      .chest_trk_meas_valid  (chest_trk_meas_valid),
      .chest_trk_meas        (chest_trk_meas),
      .win_ctl_rsp           (trk_win_rsp),
      .trk_ingress_nco_valid (trk_ingress_nco_valid),
      .trk_ingress_nco       (trk_ingress_nco),
      .trk_ingress_nco_own   (trk_ingress_nco_own),
      .trk_fram_grid_valid   (trk_fram_grid_valid),
      .trk_fram_grid         (trk_fram_grid),
      .trk_fram_slip_advance (trk_fram_slip_advance),
      .trk_fram_slip_retard  (trk_fram_slip_retard),
      .trk_ctl_stats         (trk_ctl_stats),
      .trk_ctl_drift         (trk_ctl_drift),
      .trk_ctl_fll_on        (trk_ctl_fll_on),
      .trk_ctl_dll_on        (trk_ctl_dll_on),
      .trk_srch_load_open    (trk_srch_load_open),
      .trk_srch_unshift_valid(trk_srch_unshift_valid),
      .trk_srch_unshift_at   (trk_srch_unshift_at)
  );

  assign win_ctl_rsp[WIN_TRK] = trk_win_rsp;
  assign srch_fram_sym_valid = fram_trk_sym_valid;
  assign srch_fram_sym = fram_trk_sym;

  // Sample ports, DC, gain and NCO
  pxo_ingress u_ingress (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_ingress_cfg       (ctl_ingress_cfg),
      .trk_ingress_nco_valid (trk_ingress_nco_valid),
      .trk_ingress_nco       (trk_ingress_nco),
      .trk_ingress_nco_own   (trk_ingress_nco_own),
      .s_axis_ant_tvalid     (s_axis_ant_tvalid),
      .s_axis_ant_tready     (s_axis_ant_tready),
      .s_axis_ant_tdata      (s_axis_ant_tdata),
      .ingress_fram_valid    (ingress_fram_valid),
      .ingress_fram_vec      (ingress_fram_vec),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost)
  );

  // Symbol grid, CP removal and symbol buffer
  pxo_fram u_fram (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .ctl_dp_enable        (ctl_dp_enable),
      .ctl_dp_clear         (ctl_dp_clear),
      .ctl_carrier_cfg      (ctl_carrier_cfg),
      .ctl_fram_cfg         (ctl_fram_cfg),
      .ctl_fram_slip_advance(ctl_fram_slip_advance),
      .ctl_fram_slip_retard (ctl_fram_slip_retard),
      .ctl_fram_abs_slot    (ctl_fram_abs_slot),
      .trk_fram_grid_valid  (trk_fram_grid_valid),
      .trk_fram_grid        (trk_fram_grid),
      .trk_fram_slip_advance(trk_fram_slip_advance),
      .trk_fram_slip_retard (trk_fram_slip_retard),
      .ingress_fram_valid   (ingress_fram_valid),
      .ingress_fram_vec     (ingress_fram_vec),
      .fram_ctl_slot_start  (fram_ctl_slot_start),
      .fram_ctl_slip_done   (fram_ctl_slip_done),
      .fram_trk_sym_valid   (fram_trk_sym_valid),
      .fram_trk_sym         (fram_trk_sym),
      .fram_fft_valid       (fram_fft_valid),
      .fram_fft_beat        (fram_fft_beat),
      .fram_fft_meta        (fram_fft_meta),
      .fram_ctl_busy        (fram_ctl_busy)
  );

  // Shared FFT
  pxo_fft u_fft (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ctl_dp_clear      (ctl_dp_clear),
      .ctl_carrier_cfg   (ctl_carrier_cfg),
      .fram_fft_valid    (fram_fft_valid),
      .fram_fft_beat     (fram_fft_beat),
      .fram_fft_meta     (fram_fft_meta),
      .fft_reb_valid     (fft_reb_valid),
      .fft_reb_beat      (fft_reb_beat),
      .fft_reb_done_valid(fft_reb_done_valid),
      .fft_reb_done      (fft_reb_done),
      .fft_ctl_busy      (fft_ctl_busy)
  );

  // Resource-element buffer
  pxo_reb u_reb (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_reb_flush       (ctl_reb_flush),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .fft_reb_valid       (fft_reb_valid),
      .fft_reb_beat        (fft_reb_beat),
      .fft_reb_done_valid  (fft_reb_done_valid),
      .fft_reb_done        (fft_reb_done),
      .ctl_reb_claim_valid (ctl_reb_claim_valid),
      .ctl_reb_claim       (ctl_reb_claim),
      .dmrs_reb_rd_valid   (dmrs_reb_rd_valid),
      .dmrs_reb_rd_pos     (dmrs_reb_rd_pos),
      .dmrs_reb_rd_sc      (dmrs_reb_rd_sc),
      .reb_dmrs_rd_ready   (reb_dmrs_rd_ready),
      .reb_dmrs_rd_valid   (reb_dmrs_rd_valid),
      .reb_dmrs_rd_data    (reb_dmrs_rd_data),
      .dmrs_reb_release    (dmrs_reb_release),
      .dmrs_reb_release_pos(dmrs_reb_release_pos),
      .dmrs_reb_release_idx(dmrs_reb_release_idx),
      .eq_reb_rd_valid     (eq_reb_rd_valid),
      .eq_reb_rd_pos       (eq_reb_rd_pos),
      .eq_reb_rd_sc        (eq_reb_rd_sc),
      .reb_eq_rd_ready     (reb_eq_rd_ready),
      .reb_eq_rd_valid     (reb_eq_rd_valid),
      .reb_eq_rd_data      (reb_eq_rd_data),
      .eq_reb_release      (eq_reb_release),
      .eq_reb_release_pos  (eq_reb_release_pos),
      .eq_reb_release_idx  (eq_reb_release_idx),
      .reb_sym_table       (reb_sym_table),
      .reb_ctl_overrun     (reb_ctl_overrun)
  );

  // DMRS extraction
  pxo_dmrs u_dmrs (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_be_table        (ctl_be_table),
      .reb_sym_table       (reb_sym_table),
      .dmrs_reb_rd_valid   (dmrs_port_rd_valid),
      .dmrs_reb_rd_pos     (dmrs_port_rd_pos),
      .dmrs_reb_rd_sc      (dmrs_port_rd_sc),
      .reb_dmrs_rd_ready   (dmrs_port_rd_ready),
      .reb_dmrs_rd_valid   (dmrs_port_rd_data_valid),
      .reb_dmrs_rd_data    (reb_dmrs_rd_data),
      .dmrs_reb_release    (dmrs_reb_release),
      .dmrs_reb_release_pos(dmrs_reb_release_pos),
      .dmrs_reb_release_idx(dmrs_reb_release_idx),
      .dmrs_chest_valid    (dmrs_chest_valid),
      .dmrs_chest_ready    (dmrs_chest_ready),
      .dmrs_chest_beat     (dmrs_chest_beat)
  );

  // Channel estimation
  pxo_chest u_chest (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .ctl_fram_cfg        (ctl_fram_cfg),
      .ctl_be_cfg          (ctl_be_cfg),
      .ctl_be_table        (ctl_be_table),
      .dmrs_chest_valid    (dmrs_chest_valid),
      .dmrs_chest_ready    (dmrs_chest_ready),
      .dmrs_chest_beat     (dmrs_chest_beat),
      .chest_mmse_valid    (chest_mmse_valid),
      .chest_mmse_ready    (chest_mmse_ready),
      .chest_mmse_set      (chest_mmse_set),
      .regs_chest_sel      (regs_chest_sel),
      .chest_regs_sel_valid(chest_regs_sel_valid),
      .chest_regs_sel      (chest_regs_sel),
      .chest_ctl_meas_valid(chest_ctl_meas_valid),
      .chest_ctl_meas      (chest_ctl_meas),
      .chest_trk_meas_valid(chest_trk_meas_valid),
      .chest_trk_meas      (chest_trk_meas)
  );

  // MMSE solver and weight buffer
  pxo_mmse u_mmse (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_be_cfg          (ctl_be_cfg),
      .ctl_be_table        (ctl_be_table),
      .chest_mmse_valid    (chest_mmse_valid),
      .chest_mmse_ready    (chest_mmse_ready),
      .chest_mmse_set      (chest_mmse_set),
      .mmse_eq_stamp       (mmse_eq_stamp),
      .eq_mmse_release     (eq_mmse_release),
      .eq_mmse_release_half(eq_mmse_release_half),
      .eq_mmse_rd_valid    (eq_mmse_rd_valid),
      .eq_mmse_rd_half     (eq_mmse_rd_half),
      .eq_mmse_rd_sc       (eq_mmse_rd_sc),
      .mmse_eq_rd_ready    (mmse_eq_rd_ready),
      .mmse_eq_rd_valid    (mmse_eq_rd_valid),
      .mmse_eq_rd_wset     (mmse_eq_rd_wset),
      .mmse_ctl_clamp      (mmse_ctl_clamp),
      .mmse_ctl_clamp_idx  (mmse_ctl_clamp_idx)
  );

  // Equalizer, demapper and LLR stream
  pxo_eq u_eq (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .ctl_dp_clear        (ctl_dp_clear),
      .ctl_carrier_cfg     (ctl_carrier_cfg),
      .ctl_be_cfg          (ctl_be_cfg),
      .ctl_be_table        (ctl_be_table),
      .ctl_eq_abort        (ctl_eq_abort),
      .eq_ctl_abort_done   (eq_ctl_abort_done),
      .eq_ctl_stats_valid  (eq_ctl_stats_valid),
      .ctl_eq_stats_ready  (ctl_eq_stats_ready),
      .eq_ctl_stats        (eq_ctl_stats),
      .reb_sym_table       (reb_sym_table),
      .eq_reb_rd_valid     (eq_reb_rd_valid),
      .eq_reb_rd_pos       (eq_reb_rd_pos),
      .eq_reb_rd_sc        (eq_reb_rd_sc),
      .reb_eq_rd_ready     (reb_eq_rd_ready),
      .reb_eq_rd_valid     (reb_eq_rd_valid),
      .reb_eq_rd_data      (reb_eq_rd_data),
      .eq_reb_release      (eq_reb_release),
      .eq_reb_release_pos  (eq_reb_release_pos),
      .eq_reb_release_idx  (eq_reb_release_idx),
      .mmse_eq_stamp       (mmse_eq_stamp),
      .eq_mmse_release     (eq_mmse_release),
      .eq_mmse_release_half(eq_mmse_release_half),
      .eq_mmse_rd_valid    (eq_mmse_rd_valid),
      .eq_mmse_rd_half     (eq_mmse_rd_half),
      .eq_mmse_rd_sc       (eq_mmse_rd_sc),
      .mmse_eq_rd_ready    (mmse_eq_rd_ready),
      .mmse_eq_rd_valid    (mmse_eq_rd_valid),
      .mmse_eq_rd_wset     (mmse_eq_rd_wset),
      .m_axis_llr_tvalid   (m_axis_llr_tvalid),
      .m_axis_llr_tready   (m_axis_llr_tready),
      .m_axis_llr_tdata    (m_axis_llr_tdata),
      .m_axis_llr_tkeep    (m_axis_llr_tkeep),
      .m_axis_llr_tlast    (m_axis_llr_tlast),
      .m_axis_llr_tuser    (m_axis_llr_tuser)
  );

endmodule
