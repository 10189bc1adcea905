// Grid load proof harness

module pxo_grid_fv
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            ctl_dp_enable,
    input logic            ctl_dp_clear,
    input carrier_cfg_t    ctl_carrier_cfg,
    input ingress_cfg_t    ctl_ingress_cfg,
    input fram_cfg_t       ctl_fram_cfg,
    input inflight_table_t ctl_be_table,
    input win_req_t        ctl_win_req,

    input logic            regs_seq_start,
    input srch_cfg_t       regs_seq_cfg,
    input logic            regs_seq_frame_write,
    input logic      [9:0] regs_seq_frame_sfn,
    input logic            regs_seq_frame_half,
    input logic      [9:0] regs_seq_sfn,
    input logic            regs_seq_half,

    input logic      pss_srch_start_valid,
    input vec_idx_t  pss_srch_start,
    input logic      pss_srch_tick_valid,
    input pss_tick_t pss_srch_tick,
    input logic      pss_srch_det_valid,
    input pss_det_t  pss_srch_det,
    input logic      pss_srch_rate_error,

    input logic         proc_seq_waiting,
    input logic         proc_seq_done,
    input srch_result_t proc_seq_result,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic            fram_trk_sym_valid,
    input fram_sym_start_t fram_trk_sym,
    input logic            fram_ctl_slip_done,
    input logic            fram_ctl_slot_start,

    input logic        chest_trk_meas_valid,
    input chest_meas_t chest_trk_meas
);

  // Links from the search sequencer to tracking
  logic               srch_pss_run;
  pss_cfg_t           srch_pss_cfg;
  logic               srch_trk_acq_valid;
  srch_acq_t          srch_trk_acq;
  logic               srch_trk_regrid_valid;
  grid_load_t         srch_trk_regrid;
  logic               srch_trk_align_valid;
  srch_align_t        srch_trk_align;
  logic               srch_trk_unshift;
  logic               srch_trk_hold;
  logic               trk_srch_load_open;
  logic               trk_srch_unshift_valid;
  vec_idx_t           trk_srch_unshift_at;

  // Outputs that the proof does not read
  logic               seq_proc_clear;
  logic               seq_proc_start;
  logic               seq_proc_drop;
  abs_slot_t          seq_proc_slot;
  logic               seq_proc_first;
  logic        [ 1:0] seq_proc_n_id2;
  logic               srch_ctl_busy;
  logic               srch_ctl_done;
  logic               srch_ctl_slot_valid;
  abs_slot_t          srch_ctl_slot;
  logic               seq_regs_running;
  srch_state_e        seq_regs_state;
  logic        [ 3:0] seq_regs_bursts_seen;
  logic               seq_regs_rate_error;
  vec_idx_t           seq_regs_start;
  logic        [31:0] seq_regs_pci;
  logic        [31:0] seq_regs_cfo;
  logic        [31:0] seq_regs_cfo_parts;
  logic        [31:0] seq_regs_t_off;
  vec_idx_t           seq_regs_pss_at;
  logic        [31:0] seq_regs_sss_metric;
  logic        [31:0] seq_regs_pbch_metric;
  vec_idx_t           seq_regs_acq_at;
  logic        [31:0] seq_regs_acq_metric;
  logic        [ 3:0] seq_regs_restarts;
  logic               srch_pss_accept;
  logic        [ 1:0] srch_pss_accept_id;
  srch_excl_t         srch_pss_excl;
  win_rsp_t           win_ctl_rsp;
  logic               trk_ingress_nco_valid;
  nco_load_t          trk_ingress_nco;
  logic               trk_ingress_nco_own;
  logic               trk_fram_grid_valid;
  grid_load_t         trk_fram_grid;
  logic               trk_fram_slip_advance;
  logic               trk_fram_slip_retard;
  trk_stats_t         trk_ctl_stats;
  logic        [15:0] trk_ctl_drift;
  logic               trk_ctl_fll_on;
  logic               trk_ctl_dll_on;

  // Search sequencer, the only source of the search's grid loads
  pxo_sss_seq u_seq (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_fft_size          (ctl_carrier_cfg.fft_size),
      .ctl_ssb_half          (ctl_carrier_cfg.ssb_half),
      .regs_seq_start        (regs_seq_start),
      .regs_seq_cfg          (regs_seq_cfg),
      .regs_seq_frame_write  (regs_seq_frame_write),
      .regs_seq_frame_sfn    (regs_seq_frame_sfn),
      .regs_seq_frame_half   (regs_seq_frame_half),
      .regs_seq_sfn          (regs_seq_sfn),
      .regs_seq_half         (regs_seq_half),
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
      .fram_trk_sym_valid    (fram_trk_sym_valid),
      .fram_trk_sym          (fram_trk_sym),
      .fram_ctl_slot_start   (fram_ctl_slot_start),
      .seq_proc_clear        (seq_proc_clear),
      .seq_proc_start        (seq_proc_start),
      .seq_proc_drop         (seq_proc_drop),
      .seq_proc_slot         (seq_proc_slot),
      .seq_proc_first        (seq_proc_first),
      .seq_proc_n_id2        (seq_proc_n_id2),
      .proc_seq_waiting      (proc_seq_waiting),
      .proc_seq_done         (proc_seq_done),
      .proc_seq_result       (proc_seq_result),
      .srch_ctl_busy         (srch_ctl_busy),
      .srch_ctl_done         (srch_ctl_done),
      .srch_ctl_slot_valid   (srch_ctl_slot_valid),
      .srch_ctl_slot         (srch_ctl_slot),
      .seq_regs_running      (seq_regs_running),
      .seq_regs_state        (seq_regs_state),
      .seq_regs_bursts_seen  (seq_regs_bursts_seen),
      .seq_regs_rate_error   (seq_regs_rate_error),
      .seq_regs_start        (seq_regs_start),
      .seq_regs_pci          (seq_regs_pci),
      .seq_regs_cfo          (seq_regs_cfo),
      .seq_regs_cfo_parts    (seq_regs_cfo_parts),
      .seq_regs_t_off        (seq_regs_t_off),
      .seq_regs_pss_at       (seq_regs_pss_at),
      .seq_regs_sss_metric   (seq_regs_sss_metric),
      .seq_regs_pbch_metric  (seq_regs_pbch_metric),
      .seq_regs_acq_at       (seq_regs_acq_at),
      .seq_regs_acq_metric   (seq_regs_acq_metric),
      .seq_regs_restarts     (seq_regs_restarts)
  );

  // Tracking, the only driver of the framer's grid load, with its bound checker
  pxo_trk u_trk (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .ctl_carrier_cfg       (ctl_carrier_cfg),
      .ctl_ingress_cfg       (ctl_ingress_cfg),
      .ctl_fram_cfg          (ctl_fram_cfg),
      .ctl_be_table          (ctl_be_table),
      .ctl_win_req           (ctl_win_req),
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
      .win_ctl_rsp           (win_ctl_rsp),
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

  // Start in reset
  logic init_q = 1'b1;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
  end

  // Leave every other input free, so that any search sequence and any tracking state is
  // reached
  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end
  end

  // Reach a load of each kind: the acquisition, a confirmation and the search's end
  always_comb begin
    c_acq_load : cover (rst_n && trk_fram_grid_valid && (trk_fram_grid.sym == SYM_W'(6)));
    c_confirm_load : cover (rst_n && trk_fram_grid_valid && (trk_fram_grid.sym == SYM_W'(7)));
    c_final_load : cover (rst_n && srch_trk_regrid_valid && (srch_trk_regrid.sym != SYM_W'(7)));
  end

endmodule
