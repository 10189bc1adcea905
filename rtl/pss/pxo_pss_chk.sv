// PSS detector checker

module pxo_pss_chk
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    // Only some fields are checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t ctl_carrier_cfg,
    input pss_det_t     pss_srch_det,
    input pss_tick_t    pss_srch_tick,
    input pss_cfg_t     srch_pss_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic             ingress_fram_valid,
    input logic             srch_pss_run,
    input logic             srch_pss_accept,
    input logic       [1:0] srch_pss_accept_id,
    input srch_excl_t       srch_pss_excl,
    input logic             pss_srch_start_valid,
    input vec_idx_t         pss_srch_start,
    input logic             pss_srch_tick_valid,
    input logic             pss_srch_det_valid,
    input logic             pss_srch_rate_error,

    input logic        comb_det_valid,
    // Only the order of the metrics is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input pss_metric_t comb_det_metric
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam vec_idx_t DET_BACK = 258;
  localparam int unsigned PEAK_BACK = 131;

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

  // Accept only while the unit runs
  accept_running_a :
  assert property (@(posedge clk) disable iff (!rst_n) srch_pss_accept |-> running);

  // Detections of the configured sequences, and after an accept only of its N_ID(2) unless the
  // best lies before the first narrowed sample
  logic           run_q;
  logic     [1:0] n_id2_sel_q;
  logic           accepted_q;
  logic           narrowed_q;
  logic     [1:0] accept_id_q;
  vec_idx_t       narrow_at_q;
  vec_idx_t       det_peak_at;
  logic           det_narrowed;

  assign det_peak_at  = pss_srch_det.pss_at + (vec_idx_t'(PEAK_BACK) << decim_log2);
  assign det_narrowed = narrowed_q && $signed(det_peak_at - narrow_at_q) >= 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      n_id2_sel_q <= '0;
      accepted_q  <= 1'b0;
      narrowed_q  <= 1'b0;
      accept_id_q <= '0;
      narrow_at_q <= '0;
    end else begin
      run_q <= running;
      if (!running || !run_q) begin
        n_id2_sel_q <= srch_pss_cfg.n_id2_sel;
        accepted_q  <= 1'b0;
        narrowed_q  <= 1'b0;
      end else begin
        if (srch_pss_accept) begin
          accepted_q  <= 1'b1;
          accept_id_q <= srch_pss_accept_id;
        end
        if (pss_srch_tick_valid && accepted_q && !narrowed_q) begin
          narrowed_q  <= 1'b1;
          narrow_at_q <= pss_srch_tick.at;
        end
      end
    end
  end

  det_configured_a :
  assert property (@(posedge clk) disable iff (!rst_n) (pss_srch_det_valid && !det_narrowed) |->
      ((n_id2_sel_q == 2'd3) || (pss_srch_det.n_id2 == n_id2_sel_q)));

  det_accepted_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (pss_srch_det_valid && det_narrowed) |-> (pss_srch_det.n_id2 == accept_id_q));

  // No detection lies in an exclusion window of its N_ID(2)
  vec_idx_t                   excl_span;
  logic     [SRCH_EXCL_N-1:0] det_excluded;

  assign excl_span = vec_idx_t'(1) << (decim_log2 + 5'd4);

  always_comb begin
    for (int unsigned e = 0; e < SRCH_EXCL_N; e++) begin
      det_excluded[e] = srch_pss_excl[e].valid && (srch_pss_excl[e].n_id2 == pss_srch_det.n_id2)
          && ((pss_srch_det.pss_at - srch_pss_excl[e].start) <= excl_span);
    end
  end

  det_not_excluded_a :
  assert property (@(posedge clk) disable iff (!rst_n) pss_srch_det_valid |-> (det_excluded == '0));

  // The exclusion flags of a sample are ready five cycles after its first metric, so its last
  // metric must come later than that
  localparam int unsigned MASK_LATENCY = 5;

  logic       metric_first;
  logic       metric_last;
  logic [7:0] since_first_q;

  assign metric_first = comb_det_valid && (comb_det_metric.n_id2 == 2'd0)
      && (comb_det_metric.cfo_hyp == -3'sd2);
  assign metric_last = comb_det_valid && (comb_det_metric.n_id2 == 2'd2)
      && (comb_det_metric.cfo_hyp == 3'sd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_first_q <= '0;
    end else if (metric_first) begin
      since_first_q <= 8'd1;
    end else if ((since_first_q != '0) && (since_first_q != 8'hff)) begin
      since_first_q <= since_first_q + 1'b1;
    end
  end

  mask_ready_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      metric_last |-> (since_first_q >= 8'(MASK_LATENCY)));

  // Vectors come at least three cycles apart while the unit runs
  vector_spacing_a :
  assert property (@(posedge clk) disable iff (!rst_n)
      (running && ingress_fram_valid) |=> !ingress_fram_valid ##1 !ingress_fram_valid);

endmodule
