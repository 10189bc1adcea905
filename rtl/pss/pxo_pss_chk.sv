// PSS detector checker

module pxo_pss_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    // Only the FFT size is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,
    input pss_det_t     pss_srch_det,
    input pss_tick_t    pss_srch_tick,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic     ingress_fram_valid,
    input logic     srch_pss_run,
    input logic     pss_srch_start_valid,
    input vec_idx_t pss_srch_start,
    input logic     pss_srch_tick_valid,
    input logic     pss_srch_det_valid,
    input logic     pss_srch_rate_error
);

  localparam vec_idx_t DET_BACK = 258;

  logic     [4:0] decim_log2;
  vec_idx_t       fft_mask;
  vec_idx_t       tick_prev_q;
  logic           tick_seen_q;
  vec_idx_t       det_back;
  logic           running;

  assign decim_log2 = 5'd2 + 5'(ctl_carrier_cfg.fft_size);
  assign fft_mask   = (vec_idx_t'(1) << (decim_log2 + 5'd7)) - 1'b1;
  assign det_back   = pss_srch_tick.at - pss_srch_det.pss_at;
  assign running    = srch_pss_run && ctl_dp_enable && !ctl_dp_clear;

  // Remember the last tick of the run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_prev_q <= '0;
      tick_seen_q <= 1'b0;
    end else if (!running) begin
      tick_seen_q <= 1'b0;
    end else if (pss_srch_tick_valid) begin
      tick_prev_q <= pss_srch_tick.at;
      tick_seen_q <= 1'b1;
    end
  end

  // The start vector is a multiple of N
  start_aligned_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pss_srch_start_valid |-> ((pss_srch_start & fft_mask) == '0));

  // Ticks advance by one decimated sample
  tick_order_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pss_srch_tick_valid && tick_seen_q && $past(
      running
  )) |-> (pss_srch_tick.at == tick_prev_q + (vec_idx_t'(1) << decim_log2)));

  // Nothing leaves after a stop
  quiet_stopped_a :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      running
  ) |-> !pss_srch_tick_valid && !pss_srch_det_valid && !pss_srch_start_valid &&
      !pss_srch_rate_error);

  // A detection closes with the tick 258 decimated samples after its PSS
  det_with_tick_a :
  assert property (@(posedge clk) disable iff (!rst_n) pss_srch_det_valid |-> pss_srch_tick_valid);

  det_back_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      pss_srch_det_valid |-> ((det_back & ((vec_idx_t'(1) << decim_log2) - 1'b1)) == '0)
      && ((det_back >> decim_log2) == DET_BACK));

  // Hypotheses lie in -2 to 2
  hyp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) pss_srch_tick_valid |-> ($signed(
      pss_srch_tick.cfo_hyp
  ) >= -3'sd2) && ($signed(
      pss_srch_tick.cfo_hyp
  ) <= 3'sd2));

  det_hyp_range_a :
  assert property (@(posedge clk) disable iff (!rst_n) pss_srch_det_valid |-> ($signed(
      pss_srch_det.cfo_hyp
  ) >= -3'sd2) && ($signed(
      pss_srch_det.cfo_hyp
  ) <= 3'sd2));

  // After the first detection of a run, every detection has its N_ID(2)
  logic       det_seen_q;
  logic [1:0] det_n_id2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      det_seen_q  <= 1'b0;
      det_n_id2_q <= '0;
    end else if (!running) begin
      det_seen_q <= 1'b0;
    end else if (pss_srch_det_valid && !det_seen_q) begin
      det_seen_q  <= 1'b1;
      det_n_id2_q <= pss_srch_det.n_id2;
    end
  end

  det_same_n_id2_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pss_srch_det_valid && det_seen_q && $past(
      running
  )) |-> (pss_srch_det.n_id2 == det_n_id2_q));

  // Vectors come at least three cycles apart while the unit runs
  vector_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (running && ingress_fram_valid) |=> !ingress_fram_valid ##1 !ingress_fram_valid);

endmodule
