// Tracking: acquisition loads of the search

module pxo_trk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,
    input ingress_cfg_t ctl_ingress_cfg,
    input win_req_t     ctl_win_req,

    input logic ingress_fram_valid,
    input logic srch_pss_run,

    input logic       srch_trk_acq_valid,
    input srch_acq_t  srch_trk_acq,
    input logic       srch_trk_regrid_valid,
    input grid_load_t srch_trk_regrid,

    output win_rsp_t          win_ctl_rsp,
    output logic              trk_ingress_nco_valid,
    output nco_load_t         trk_ingress_nco,
    output logic              trk_ingress_nco_own,
    output logic              trk_fram_grid_valid,
    output grid_load_t        trk_fram_grid,
    output logic              trk_fram_slip_advance,
    output logic              trk_fram_slip_retard,
    output trk_stats_t        trk_ctl_stats,
    output logic       [15:0] trk_ctl_drift
);

  localparam vec_idx_t START_LEAD = 32;
  localparam int unsigned LOAD_AHEAD = 539;

  // Count the vectors since enable, as pxo_pss does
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

  // Vector counts of the carrier
  logic     [ 3:0] fft_log2;
  logic     [ 4:0] decim_log2;
  vec_idx_t        start_vec;
  vec_idx_t        acq_at;
  logic     [31:0] hyp_step;
  logic            run_q;
  logic            run_rise;

  assign fft_log2 = 4'd9 + 4'(ctl_carrier_cfg.fft_size);
  assign decim_log2 = 5'd2 + 5'(ctl_carrier_cfg.fft_size);
  assign start_vec  = ((vec_count_q + START_LEAD + (vec_idx_t'(1) << fft_log2) - 1'b1) >> fft_log2)
      << fft_log2;
  assign acq_at = srch_trk_acq.pss_at + (vec_idx_t'(LOAD_AHEAD) << decim_log2);
  assign hyp_step = $unsigned(32'(srch_trk_acq.cfo_hyp) <<< (5'd31 - 5'(fft_log2)));
  assign run_rise = srch_pss_run && !run_q;

  // Issue the loads
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q                 <= 1'b0;
      trk_ingress_nco_valid <= 1'b0;
      trk_ingress_nco       <= '0;
      trk_ingress_nco_own   <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
      trk_fram_grid         <= '0;
    end else if (!ctl_dp_enable || ctl_dp_clear) begin
      run_q                 <= 1'b0;
      trk_ingress_nco_valid <= 1'b0;
      trk_ingress_nco_own   <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
    end else begin
      run_q                 <= srch_pss_run;
      trk_ingress_nco_valid <= 1'b0;
      trk_fram_grid_valid   <= 1'b0;
      if (run_rise) begin
        trk_ingress_nco_valid <= 1'b1;
        trk_ingress_nco       <= '{at: start_vec, freq: ctl_ingress_cfg.nco_freq};
        trk_ingress_nco_own   <= 1'b1;
      end else if (srch_trk_acq_valid) begin
        trk_ingress_nco_valid <= 1'b1;
        trk_ingress_nco       <= '{at: acq_at, freq: ctl_ingress_cfg.nco_freq + hyp_step};
        trk_fram_grid_valid   <= 1'b1;
        trk_fram_grid         <= '{at: acq_at, sym: SYM_W'(6)};
      end else if (srch_trk_regrid_valid) begin
        trk_fram_grid_valid <= 1'b1;
        trk_fram_grid       <= srch_trk_regrid;
      end
    end
  end

  // The loops are not built: no slips, no drift, zero figures and no registers
  assign trk_fram_slip_advance = 1'b0;
  assign trk_fram_slip_retard  = 1'b0;
  assign trk_ctl_stats         = '0;
  assign trk_ctl_drift         = '0;
  assign win_ctl_rsp           = '0;

  logic unused_inputs;

  assign unused_inputs = ^{
    ctl_win_req,
    ctl_carrier_cfg.n_rb,
    ctl_carrier_cfg.f0_phase,
    ctl_carrier_cfg.ssb_center,
    ctl_ingress_cfg.dc_enable,
    ctl_ingress_cfg.gain,
    srch_trk_acq.n_id2
  };

endmodule
