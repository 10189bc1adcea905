// PSS detector of the cell search

module pxo_pss
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic             srch_pss_run,
    input pss_cfg_t         srch_pss_cfg,
    input logic             srch_pss_accept,
    input logic       [1:0] srch_pss_accept_id,
    input srch_excl_t       srch_pss_excl,

    output logic      pss_srch_start_valid,
    output vec_idx_t  pss_srch_start,
    output logic      pss_srch_tick_valid,
    output pss_tick_t pss_srch_tick,
    output logic      pss_srch_det_valid,
    output pss_det_t  pss_srch_det,
    output logic      pss_srch_rate_error
);

  typedef enum logic [1:0] {
    ST_IDLE = 2'd0,
    ST_WAIT = 2'd1,
    ST_RUN  = 2'd2
  } state_e;

  logic unused_carrier;

  assign unused_carrier = ^{ctl_carrier_cfg.f0_phase, ctl_carrier_cfg.ssb_half};

  // Count the vectors since enable
  vec_idx_t vec_count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vec_count_q <= '0;
    end else if (!ctl_dp_enable || ctl_dp_clear) begin
      vec_count_q <= '0;
    end else if (ingress_fram_valid) begin
      vec_count_q <= vec_count_q + 1'b1;
    end
  end

  // Start on the first multiple of N at least 32 vectors ahead
  localparam vec_idx_t START_LEAD = 32;

  logic           run_q;
  logic           run_rise;
  state_e         state_q;
  vec_idx_t       start_q;
  pss_cfg_t       cfg_q;
  logic     [3:0] fft_log2;
  vec_idx_t       start_next;
  logic           pss_clear;
  logic           take;
  logic           first;

  assign run_rise = srch_pss_run && !run_q;
  assign fft_log2 = 4'd9 + 4'(ctl_carrier_cfg.fft_size);
  assign start_next = ((vec_count_q + START_LEAD + (vec_idx_t'(1) << fft_log2) - 1'b1) >> fft_log2)
      << fft_log2;
  assign pss_clear = !srch_pss_run || run_rise || !ctl_dp_enable || ctl_dp_clear;
  assign first = (state_q == ST_WAIT) && ingress_fram_valid && (vec_count_q == start_q);
  assign take = ingress_fram_valid && !pss_clear && ((state_q == ST_RUN) || first);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      state_q <= ST_IDLE;
      start_q <= '0;
      cfg_q   <= '0;
    end else begin
      run_q <= srch_pss_run && ctl_dp_enable && !ctl_dp_clear;
      if (!srch_pss_run || !ctl_dp_enable || ctl_dp_clear) begin
        state_q <= ST_IDLE;
      end else if (run_rise) begin
        state_q <= ST_WAIT;
        start_q <= start_next;
        cfg_q   <= srch_pss_cfg;
      end else if (first) begin
        state_q <= ST_RUN;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_srch_start_valid <= 1'b0;
      pss_srch_start       <= '0;
    end else begin
      pss_srch_start_valid <= first && !pss_clear;
      if (first && !pss_clear) begin
        pss_srch_start <= start_q;
      end
    end
  end

  // Shift the SSB to DC
  logic     mix_fir_valid;
  logic     mix_fir_first;
  ant_vec_t mix_fir_vec;

  pxo_pss_mix u_mix (
      .clk           (clk),
      .rst_n         (rst_n),
      .pss_clear     (pss_clear),
      .ctl_fft_size  (ctl_carrier_cfg.fft_size),
      .ctl_n_rb      (ctl_carrier_cfg.n_rb),
      .ctl_ssb_center(ctl_carrier_cfg.ssb_center),
      .top_mix_valid (take),
      .top_mix_first (first),
      .top_mix_vec   (ingress_fram_vec),
      .mix_fir_valid (mix_fir_valid),
      .mix_fir_first (mix_fir_first),
      .mix_fir_vec   (mix_fir_vec)
  );

  // Decimate
  logic     fir_corr_valid;
  ant_vec_t fir_corr_vec;

  pxo_pss_fir u_fir (
      .clk           (clk),
      .rst_n         (rst_n),
      .pss_clear     (pss_clear),
      .ctl_fft_size  (ctl_carrier_cfg.fft_size),
      .mix_fir_valid (mix_fir_valid),
      .mix_fir_first (mix_fir_first),
      .mix_fir_vec   (mix_fir_vec),
      .fir_corr_valid(fir_corr_valid),
      .fir_corr_vec  (fir_corr_vec)
  );

  // Correlate
  logic       corr_comb_valid;
  pss_group_t corr_comb_group;

  pxo_pss_corr u_corr (
      .clk                (clk),
      .rst_n              (rst_n),
      .pss_clear          (pss_clear),
      .fir_corr_valid     (fir_corr_valid),
      .fir_corr_vec       (fir_corr_vec),
      .corr_comb_valid    (corr_comb_valid),
      .corr_comb_group    (corr_comb_group),
      .corr_top_rate_error(pss_srch_rate_error)
  );

  // Combine hypotheses and antennas
  logic        comb_det_valid;
  pss_metric_t comb_det_metric;

  pxo_pss_comb u_comb (
      .clk            (clk),
      .rst_n          (rst_n),
      .pss_clear      (pss_clear),
      .corr_comb_valid(corr_comb_valid),
      .corr_comb_group(corr_comb_group),
      .comb_det_valid (comb_det_valid),
      .comb_det_metric(comb_det_metric)
  );

  // Mark the excluded sequences
  logic [PSS_SEQS-1:0] mask_det_excl;

  pxo_pss_mask u_mask (
      .clk                (clk),
      .rst_n              (rst_n),
      .pss_clear          (pss_clear),
      .top_mask_start     (start_q),
      .top_mask_decim_log2(pss_decim_log2(ctl_carrier_cfg.fft_size)),
      .srch_pss_excl      (srch_pss_excl),
      .comb_det_valid     (comb_det_valid),
      .comb_det_metric    (comb_det_metric),
      .mask_det_excl      (mask_det_excl)
  );

  // Detect
  logic accept;

  assign accept = srch_pss_accept && !pss_clear;

  pxo_pss_det u_det (
      .clk                (clk),
      .rst_n              (rst_n),
      .pss_clear          (pss_clear),
      .top_det_cfg        (cfg_q),
      .top_det_start      (start_q),
      .top_det_decim_log2 (pss_decim_log2(ctl_carrier_cfg.fft_size)),
      .fir_corr_valid     (fir_corr_valid),
      .fir_corr_vec       (fir_corr_vec),
      .top_det_accept     (accept),
      .top_det_accept_id  (srch_pss_accept_id),
      .comb_det_valid     (comb_det_valid),
      .comb_det_metric    (comb_det_metric),
      .mask_det_excl      (mask_det_excl),
      .pss_srch_tick_valid(pss_srch_tick_valid),
      .pss_srch_tick      (pss_srch_tick),
      .pss_srch_det_valid (pss_srch_det_valid),
      .pss_srch_det       (pss_srch_det)
  );

endmodule
