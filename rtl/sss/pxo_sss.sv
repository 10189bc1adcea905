// Cell search sequencer, SSS and PBCH DMRS detection

module pxo_sss
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,
    input fram_cfg_t    ctl_fram_cfg,
    input win_req_t     ctl_win_req,
    input logic         ctl_srch_idle,

    output win_rsp_t  win_ctl_rsp,
    output logic      srch_ctl_busy,
    output logic      srch_ctl_done,
    output logic      srch_ctl_slot_valid,
    output abs_slot_t srch_ctl_slot,

    output logic             srch_pss_run,
    output pss_cfg_t         srch_pss_cfg,
    output logic             srch_pss_accept,
    output logic       [1:0] srch_pss_accept_id,
    output srch_excl_t       srch_pss_excl,

    input logic      pss_srch_start_valid,
    input vec_idx_t  pss_srch_start,
    input logic      pss_srch_tick_valid,
    input pss_tick_t pss_srch_tick,
    input logic      pss_srch_det_valid,
    input pss_det_t  pss_srch_det,
    input logic      pss_srch_rate_error,

    output logic        srch_trk_acq_valid,
    output srch_acq_t   srch_trk_acq,
    output logic        srch_trk_regrid_valid,
    output grid_load_t  srch_trk_regrid,
    output logic        srch_trk_align_valid,
    output srch_align_t srch_trk_align,
    output logic        srch_trk_unshift,
    output logic        srch_trk_hold,
    input  logic        trk_srch_load_open,
    input  logic        trk_srch_unshift_valid,
    input  vec_idx_t    trk_srch_unshift_at,

    input logic            fram_trk_sym_valid,
    input fram_sym_start_t fram_trk_sym,
    input logic            fram_ctl_slot_start,

    input reb_sym_table_t reb_sym_table,

    output logic                srch_dmrs_rd_valid,
    output reb_pos_t            srch_dmrs_rd_pos,
    output logic     [SC_W-1:0] srch_dmrs_rd_sc,
    input  logic                dmrs_srch_rd_ready,
    input  logic                dmrs_srch_rd_valid,
    input  re_vec_t             dmrs_srch_rd_data
);

  ant_vec_t            rd_sample;
  logic                regs_seq_start;
  srch_cfg_t           regs_seq_cfg;
  logic                regs_seq_frame_write;
  logic         [ 9:0] regs_seq_frame_sfn;
  logic                regs_seq_frame_half;
  logic         [ 9:0] regs_seq_sfn;
  logic                regs_seq_half;
  logic                seq_regs_running;
  srch_state_e         seq_regs_state;
  logic         [ 3:0] seq_regs_bursts_seen;
  logic                seq_regs_rate_error;
  logic         [ 3:0] seq_regs_restarts;
  vec_idx_t            seq_regs_start;
  logic         [31:0] seq_regs_pci;
  logic         [31:0] seq_regs_cfo;
  logic         [31:0] seq_regs_cfo_parts;
  logic         [31:0] seq_regs_t_off;
  vec_idx_t            seq_regs_pss_at;
  logic         [31:0] seq_regs_sss_metric;
  logic         [31:0] seq_regs_pbch_metric;
  vec_idx_t            seq_regs_acq_at;
  logic         [31:0] seq_regs_acq_metric;
  logic                seq_proc_clear;
  logic                seq_proc_start;
  logic                seq_proc_drop;
  abs_slot_t           seq_proc_slot;
  logic                seq_proc_first;
  logic         [ 1:0] seq_proc_n_id2;
  logic                proc_seq_busy;
  logic                proc_seq_waiting;
  logic                proc_seq_done;
  srch_result_t        proc_seq_result;
  logic                unused_carrier;

  // Unused fields, and the busy flag of the burst processor for its testbench and checker
  assign unused_carrier = ^{
    ctl_carrier_cfg.f0_phase, ctl_carrier_cfg.n_rb, ctl_fram_cfg.grid_offset, proc_seq_busy
  };

  // Register window
  pxo_sss_regs u_regs (
      .clk                 (clk),
      .rst_n               (rst_n),
      .ctl_win_req         (ctl_win_req),
      .win_ctl_rsp         (win_ctl_rsp),
      .ctl_dp_enable       (ctl_dp_enable),
      .ctl_srch_idle       (ctl_srch_idle),
      .seq_regs_running    (seq_regs_running),
      .seq_regs_state      (seq_regs_state),
      .seq_regs_bursts_seen(seq_regs_bursts_seen),
      .seq_regs_rate_error (seq_regs_rate_error),
      .seq_regs_restarts   (seq_regs_restarts),
      .seq_regs_start      (seq_regs_start),
      .seq_regs_pci        (seq_regs_pci),
      .seq_regs_cfo        (seq_regs_cfo),
      .seq_regs_cfo_parts  (seq_regs_cfo_parts),
      .seq_regs_t_off      (seq_regs_t_off),
      .seq_regs_pss_at     (seq_regs_pss_at),
      .seq_regs_sss_metric (seq_regs_sss_metric),
      .seq_regs_pbch_metric(seq_regs_pbch_metric),
      .seq_regs_acq_at     (seq_regs_acq_at),
      .seq_regs_acq_metric (seq_regs_acq_metric),
      .regs_seq_start      (regs_seq_start),
      .regs_seq_cfg        (regs_seq_cfg),
      .regs_seq_frame_write(regs_seq_frame_write),
      .regs_seq_frame_sfn  (regs_seq_frame_sfn),
      .regs_seq_frame_half (regs_seq_frame_half),
      .regs_seq_sfn        (regs_seq_sfn),
      .regs_seq_half       (regs_seq_half)
  );

  // Sequence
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
      .seq_regs_restarts     (seq_regs_restarts),
      .seq_regs_start        (seq_regs_start),
      .seq_regs_pci          (seq_regs_pci),
      .seq_regs_cfo          (seq_regs_cfo),
      .seq_regs_cfo_parts    (seq_regs_cfo_parts),
      .seq_regs_t_off        (seq_regs_t_off),
      .seq_regs_pss_at       (seq_regs_pss_at),
      .seq_regs_sss_metric   (seq_regs_sss_metric),
      .seq_regs_pbch_metric  (seq_regs_pbch_metric),
      .seq_regs_acq_at       (seq_regs_acq_at),
      .seq_regs_acq_metric   (seq_regs_acq_metric)
  );

  // Floor the REs to the 16-bit values of the search
  always_comb begin
    for (int unsigned ant = 0; ant < N_ANT; ant++) begin
      rd_sample[ant].re = SAMPLE_W'(dmrs_srch_rd_data[ant].re >>> RE_FRAC_W);
      rd_sample[ant].im = SAMPLE_W'(dmrs_srch_rd_data[ant].im >>> RE_FRAC_W);
    end
  end

  // Burst processor
  pxo_sss_proc u_proc (
      .clk               (clk),
      .rst_n             (rst_n),
      .srch_clear        (seq_proc_clear),
      .ctl_ssb_center    (ctl_carrier_cfg.ssb_center),
      .ctl_ssb_half      (ctl_carrier_cfg.ssb_half),
      .ctl_fft_size      (ctl_carrier_cfg.fft_size),
      .ctl_backoff       (ctl_fram_cfg.backoff),
      .seq_proc_start    (seq_proc_start),
      .seq_proc_drop     (seq_proc_drop),
      .seq_proc_slot     (seq_proc_slot),
      .seq_proc_first    (seq_proc_first),
      .seq_proc_n_id2    (seq_proc_n_id2),
      .reb_sym_table     (reb_sym_table),
      .srch_dmrs_rd_valid(srch_dmrs_rd_valid),
      .srch_dmrs_rd_pos  (srch_dmrs_rd_pos),
      .srch_dmrs_rd_sc   (srch_dmrs_rd_sc),
      .dmrs_srch_rd_ready(dmrs_srch_rd_ready),
      .dmrs_srch_rd_valid(dmrs_srch_rd_valid),
      .dmrs_srch_rd_data (rd_sample),
      .proc_seq_busy     (proc_seq_busy),
      .proc_seq_waiting  (proc_seq_waiting),
      .proc_seq_done     (proc_seq_done),
      .proc_seq_result   (proc_seq_result)
  );

endmodule
