// PSS power average and peak detector

module pxo_pss_det
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic           pss_clear,
    input pss_cfg_t       top_det_cfg,
    input vec_idx_t       top_det_start,
    input logic     [2:0] top_det_decim_log2,

    input logic     fir_corr_valid,
    input ant_vec_t fir_corr_vec,

    input logic       top_det_accept,
    input logic [1:0] top_det_accept_id,

    input logic        comb_det_valid,
    input pss_metric_t comb_det_metric,

    input logic [PSS_SEQS-1:0] mask_det_excl,

    output logic      pss_srch_tick_valid,
    output pss_tick_t pss_srch_tick,
    output logic      pss_srch_det_valid,
    output pss_det_t  pss_srch_det
);

  localparam int unsigned SQ_W = 2 * SAMPLE_W - 2;
  localparam int unsigned ANT_POW_W = SQ_W + 1;
  localparam int unsigned SPLIT = 21;

  // Square the decimated samples
  logic            p0_valid_q;
  logic [SQ_W-1:0] p0_sq_q    [N_ANT][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p0_valid_q <= 1'b0;
    end else begin
      p0_valid_q <= fir_corr_valid && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (fir_corr_valid) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        p0_sq_q[a][0] <= SQ_W'($unsigned(32'(fir_corr_vec[a].re) * 32'(fir_corr_vec[a].re)));
        p0_sq_q[a][1] <= SQ_W'($unsigned(32'(fir_corr_vec[a].im) * 32'(fir_corr_vec[a].im)));
      end
    end
  end

  // Sum per antenna, then over antennas
  logic                 p1_valid_q;
  logic [ANT_POW_W-1:0] p1_pow_q   [N_ANT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid_q <= 1'b0;
    end else begin
      p1_valid_q <= p0_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p0_valid_q) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        p1_pow_q[a] <= ANT_POW_W'(p0_sq_q[a][0]) + ANT_POW_W'(p0_sq_q[a][1]);
      end
    end
  end

  logic                 p2_valid_q;
  logic [PSS_POW_W-1:0] p2_pow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p2_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_valid_q) begin
      p2_pow_q <= PSS_POW_W'(p1_pow_q[0]) + PSS_POW_W'(p1_pow_q[1]) + PSS_POW_W'(p1_pow_q[2])
          + PSS_POW_W'(p1_pow_q[3]);
    end
  end

  // Window energy W, the sum of the last 128 sample energies. The energy of sample j - 128
  // comes from a register file written with E[j] as it is read.
  logic [PSS_BLOCK_W-1:0] e_index_q;
  logic                   e_full_q;
  logic [  PSS_POW_W-1:0] e_old;
  logic                   p3_valid_q;
  logic                   p3_full_q;
  logic [  PSS_POW_W-1:0] p3_pow_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_index_q <= '0;
      e_full_q  <= 1'b0;
    end else if (pss_clear) begin
      e_index_q <= '0;
      e_full_q  <= 1'b0;
    end else if (p2_valid_q) begin
      e_index_q <= e_index_q + 1'b1;
      if (e_index_q == PSS_BLOCK_W'(PSS_BLOCK - 1)) begin
        e_full_q <= 1'b1;
      end
    end
  end

  pxo_rf_1r1w #(
      .DEPTH(PSS_BLOCK),
      .WIDTH(PSS_POW_W)
  ) u_energy (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (p2_valid_q),
      .waddr(e_index_q),
      .wdata(p2_pow_q),
      .re   (p2_valid_q),
      .raddr(e_index_q),
      .rdata(e_old)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p3_valid_q <= 1'b0;
    end else begin
      p3_valid_q <= p2_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p2_valid_q) begin
      p3_full_q <= e_full_q;
      p3_pow_q  <= p2_pow_q;
    end
  end

  // Energy difference, then the running sum
  logic                         p4_valid_q;
  logic signed [   PSS_POW_W:0] p4_diff_q;
  logic        [PSS_BSUM_W-1:0] energy_sum_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p4_valid_q <= 1'b0;
    end else begin
      p4_valid_q <= p3_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (p3_valid_q) begin
      p4_diff_q <= $signed({1'b0, p3_pow_q}) - $signed({1'b0, p3_full_q ? e_old : '0});
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_sum_q <= '0;
    end else if (pss_clear) begin
      energy_sum_q <= '0;
    end else if (p4_valid_q) begin
      energy_sum_q <= energy_sum_q + $unsigned(PSS_BSUM_W'(p4_diff_q));
    end
  end

  logic p5_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_valid_q <= 1'b0;
    end else begin
      p5_valid_q <= p4_valid_q && !pss_clear;
    end
  end

  // Hold W of each sample until its metrics arrive, at most three samples ahead of them
  localparam int unsigned HOLD = 4;

  logic [PSS_BSUM_W-1:0] hold_q    [HOLD];
  logic [           1:0] hold_wr_q;
  logic [           1:0] hold_rd_q;
  logic                  hold_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_wr_q <= '0;
      hold_rd_q <= '0;
    end else if (pss_clear) begin
      hold_wr_q <= '0;
      hold_rd_q <= '0;
    end else begin
      if (p5_valid_q) begin
        hold_wr_q <= hold_wr_q + 1'b1;
      end
      if (hold_pop) begin
        hold_rd_q <= hold_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (p5_valid_q) begin
      hold_q[hold_wr_q] <= energy_sum_q;
    end
  end

  // Levels of the sample at floor(THR / 2) and at THR. The full level is built from the half
  // one, so one multiplier serves both factors and the choice can wait for the accept.
  logic [      PSS_THR_W-1:0] half_factor;
  logic                       l0_valid_q;
  logic [     PSS_BSUM_W-1:0] l0_window_q;
  logic                       l1_valid_q;
  logic [SPLIT+PSS_THR_W-1:0] l1_low_q;
  logic [      PSS_CMP_W-1:0] l1_high_q;
  logic [     PSS_BSUM_W-1:0] l1_window_q;
  logic                       l2_valid_q;
  logic [      PSS_CMP_W-1:0] l2_half_q;
  logic [     PSS_BSUM_W-1:0] l2_window_q;
  logic [      PSS_CMP_W-1:0] level_half_q;
  logic [      PSS_CMP_W-1:0] level_full_q;
  logic [    PSS_LEVEL_W-1:0] window_next_q;

  assign half_factor = top_det_cfg.thr >> 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_valid_q <= 1'b0;
      l1_valid_q <= 1'b0;
      l2_valid_q <= 1'b0;
    end else begin
      l0_valid_q <= hold_pop && !pss_clear;
      l1_valid_q <= l0_valid_q && !pss_clear;
      l2_valid_q <= l1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_pop) begin
      l0_window_q <= hold_q[hold_rd_q];
    end
    if (l0_valid_q) begin
      l1_low_q <= (SPLIT + PSS_THR_W)'(l0_window_q[SPLIT-1:0]) * (SPLIT + PSS_THR_W)'(half_factor);
      l1_high_q <= PSS_CMP_W'(l0_window_q[PSS_BSUM_W-1:SPLIT]) * PSS_CMP_W'(half_factor);
      l1_window_q <= l0_window_q;
    end
    if (l1_valid_q) begin
      l2_half_q   <= (l1_high_q << SPLIT) + PSS_CMP_W'(l1_low_q);
      l2_window_q <= l1_window_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_half_q  <= '0;
      level_full_q  <= '0;
      window_next_q <= '0;
    end else if (pss_clear) begin
      level_half_q  <= '0;
      level_full_q  <= '0;
      window_next_q <= '0;
    end else if (l2_valid_q) begin
      level_half_q  <= l2_half_q;
      level_full_q  <= (l2_half_q << 1) + (top_det_cfg.thr[0] ? PSS_CMP_W'(l2_window_q) : '0);
      window_next_q <= l2_window_q;
    end
  end

  // Keep the best metric of each sequence over the hypotheses
  typedef struct packed {
    logic                        set;
    logic [1:0]                  n_id2;
    logic signed [PSS_HYP_W-1:0] cfo_hyp;
    logic [PSS_METRIC_W-1:0]     metric;
  } cand_t;

  localparam int unsigned CANDS = PSS_SEQS + 1;
  localparam logic [1:0] CAND_BASE = 2'(PSS_SEQS);

  logic metric_first;
  logic metric_last;
  logic seq_first;
  cand_t seq_cand_q[PSS_SEQS];
  cand_t seq_next;

  assign metric_first = (comb_det_metric.n_id2 == 2'd0) && (comb_det_metric.cfo_hyp == -3'sd2);
  assign metric_last = (comb_det_metric.n_id2 == 2'd2) && (comb_det_metric.cfo_hyp == 3'sd2);
  assign seq_first = (comb_det_metric.cfo_hyp == -3'sd2);
  assign hold_pop = comb_det_valid && metric_first;

  always_comb begin
    seq_next = seq_cand_q[comb_det_metric.n_id2];
    if (seq_first || (comb_det_metric.metric > seq_next.metric)) begin
      seq_next.set     = 1'b1;
      seq_next.n_id2   = comb_det_metric.n_id2;
      seq_next.cfo_hyp = comb_det_metric.cfo_hyp;
      seq_next.metric  = comb_det_metric.metric;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned u = 0; u < PSS_SEQS; u++) begin
        seq_cand_q[u] <= '0;
      end
    end else if (pss_clear) begin
      for (int unsigned u = 0; u < PSS_SEQS; u++) begin
        seq_cand_q[u] <= '0;
      end
    end else if (comb_det_valid) begin
      seq_cand_q[comb_det_metric.n_id2] <= seq_next;
    end
  end

  // Drop the excluded sequences of the sample
  logic         e0_valid_q;
  cand_t        e0_seq_q   [PSS_SEQS];
  logic  [31:0] e0_j_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e0_valid_q <= 1'b0;
    end else begin
      e0_valid_q <= comb_det_valid && metric_last && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (comb_det_valid && metric_last) begin
      for (int unsigned u = 0; u < PSS_SEQS; u++) begin
        if (mask_det_excl[u]) begin
          e0_seq_q[u] <= '0;
        end else begin
          e0_seq_q[u] <= (u == PSS_SEQS - 1) ? seq_next : seq_cand_q[u];
        end
      end
      e0_j_q <= comb_det_metric.j;
    end
  end

  // Candidate over the configured sequences, the earliest winning a tie
  logic  [PSS_SEQS-1:0] configured;
  cand_t                base_cand;
  logic                 e1_valid_q;
  cand_t                e1_cand_q  [CANDS];
  logic  [        31:0] e1_j_q;

  always_comb begin
    for (int unsigned u = 0; u < PSS_SEQS; u++) begin
      configured[u] = (top_det_cfg.n_id2_sel == 2'd3) || (top_det_cfg.n_id2_sel == 2'(u));
    end
    base_cand = '0;
    for (int unsigned u = 0; u < PSS_SEQS; u++) begin
      if (configured[u] && e0_seq_q[u].set
          && (!base_cand.set || (e0_seq_q[u].metric > base_cand.metric))) begin
        base_cand = e0_seq_q[u];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e1_valid_q <= 1'b0;
    end else begin
      e1_valid_q <= e0_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (e0_valid_q) begin
      for (int unsigned u = 0; u < PSS_SEQS; u++) begin
        e1_cand_q[u] <= e0_seq_q[u];
      end
      e1_cand_q[CAND_BASE] <= base_cand;
      e1_j_q <= e0_j_q;
    end
  end

  // Compare every candidate with its level and with the best of the window. The best changes
  // only at the previous sample's decision, so both compares can run ahead of the accept.
  logic                  open_q;
  cand_t                 best_q;
  logic                  e2_valid_q;
  cand_t                 e2_cand_q   [CANDS];
  logic  [    CANDS-1:0] e2_passes_q;
  logic  [    CANDS-1:0] e2_better_q;
  logic  [         31:0] e2_j_q;
  logic  [PSS_CMP_W-1:0] cand_level  [CANDS];
  logic  [    CANDS-1:0] passes_next;
  logic  [    CANDS-1:0] better_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e2_valid_q <= 1'b0;
    end else begin
      e2_valid_q <= e1_valid_q && !pss_clear;
    end
  end

  always_comb begin
    for (int unsigned k = 0; k < CANDS; k++) begin
      cand_level[k] = (k == CANDS - 1) ? level_full_q : level_half_q;
      passes_next[k] = e1_cand_q[k].set
          && ((PSS_CMP_W'(e1_cand_q[k].metric) << PSS_THR_SHIFT) > cand_level[k]);
      better_next[k] = e1_cand_q[k].set && (!best_q.set || (e1_cand_q[k].metric > best_q.metric));
    end
  end

  always_ff @(posedge clk) begin
    if (e1_valid_q) begin
      for (int unsigned k = 0; k < CANDS; k++) begin
        e2_cand_q[k] <= e1_cand_q[k];
      end
      e2_passes_q <= passes_next;
      e2_better_q <= better_next;
      e2_j_q      <= e1_j_q;
    end
  end

  // Narrow to the accepted sequence at half the factor, from the sample whose tick leaves
  // after the accept. An accept in this cycle therefore already counts.
  logic       restricted_q;
  logic [1:0] restricted_id_q;
  logic       restricted;
  logic [1:0] pick;

  assign restricted = restricted_q || top_det_accept;
  assign pick = !restricted ? CAND_BASE : (top_det_accept ? top_det_accept_id : restricted_id_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restricted_q    <= 1'b0;
      restricted_id_q <= '0;
    end else if (pss_clear) begin
      restricted_q    <= 1'b0;
      restricted_id_q <= '0;
    end else if (top_det_accept) begin
      restricted_q    <= 1'b1;
      restricted_id_q <= top_det_accept_id;
    end
  end

  // Follow the peak window
  logic                    armed;
  cand_t                   cand;
  logic                    passes;
  logic                    better;
  logic                    window_close;
  logic  [PSS_BLOCK_W-1:0] window_count_q;
  logic  [           31:0] best_j_q;
  logic  [PSS_LEVEL_W-1:0] best_level_q;

  assign armed = (e2_j_q >= PSS_ARM);
  assign cand = e2_cand_q[pick];
  assign passes = e2_passes_q[pick];
  assign better = e2_better_q[pick];
  assign window_close = open_q && !better && (window_count_q == PSS_BLOCK_W'(PSS_WINDOW - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q         <= 1'b0;
      window_count_q <= '0;
      best_q         <= '0;
      best_j_q       <= '0;
      best_level_q   <= '0;
    end else if (pss_clear) begin
      open_q         <= 1'b0;
      window_count_q <= '0;
      best_q         <= '0;
      best_j_q       <= '0;
      best_level_q   <= '0;
    end else if (e2_valid_q) begin
      if (!open_q) begin
        if (armed && passes) begin
          open_q         <= 1'b1;
          window_count_q <= '0;
          best_q         <= cand;
          best_j_q       <= e2_j_q;
          best_level_q   <= window_next_q;
        end
      end else if (better) begin
        best_q         <= cand;
        best_j_q       <= e2_j_q;
        best_level_q   <= window_next_q;
        window_count_q <= '0;
      end else if (window_close) begin
        open_q <= 1'b0;
      end else begin
        window_count_q <= window_count_q + 1'b1;
      end
    end
  end

  // Report the tick and the closing window
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pss_srch_tick_valid <= 1'b0;
      pss_srch_det_valid  <= 1'b0;
    end else begin
      pss_srch_tick_valid <= e2_valid_q && !pss_clear;
      pss_srch_det_valid  <= e2_valid_q && window_close && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (e2_valid_q) begin
      pss_srch_tick.at      <= top_det_start + (e2_j_q << top_det_decim_log2);
      pss_srch_tick.metric  <= cand.metric;
      pss_srch_tick.n_id2   <= cand.n_id2;
      pss_srch_tick.cfo_hyp <= cand.cfo_hyp;
    end
    if (e2_valid_q && window_close) begin
      pss_srch_det.pss_at  <= top_det_start + ((best_j_q - PSS_PEAK_BACK) << top_det_decim_log2);
      pss_srch_det.n_id2   <= best_q.n_id2;
      pss_srch_det.cfo_hyp <= best_q.cfo_hyp;
      pss_srch_det.metric  <= best_q.metric;
      pss_srch_det.level   <= best_level_q;
    end
  end

endmodule
