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

    input logic        comb_det_valid,
    input pss_metric_t comb_det_metric,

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

  // Factor of the sample, THR until the first detection and THR / 2 after it
  logic                       restricted_q;
  logic [                1:0] restricted_id_q;
  logic [      PSS_THR_W-1:0] factor;
  logic                       l0_valid_q;
  logic [      PSS_THR_W-1:0] l0_factor_q;
  logic [     PSS_BSUM_W-1:0] l0_window_q;
  logic                       l1_valid_q;
  logic [SPLIT+PSS_THR_W-1:0] l1_low_q;
  logic [      PSS_CMP_W-1:0] l1_high_q;
  logic [     PSS_BSUM_W-1:0] l1_window_q;
  logic [      PSS_CMP_W-1:0] level_next_q;
  logic [    PSS_LEVEL_W-1:0] window_next_q;

  assign factor = restricted_q ? (top_det_cfg.thr >> 1) : top_det_cfg.thr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      l0_valid_q <= 1'b0;
      l1_valid_q <= 1'b0;
    end else begin
      l0_valid_q <= hold_pop && !pss_clear;
      l1_valid_q <= l0_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_pop) begin
      l0_factor_q <= factor;
      l0_window_q <= hold_q[hold_rd_q];
    end
    if (l0_valid_q) begin
      l1_low_q <= (SPLIT + PSS_THR_W)'(l0_window_q[SPLIT-1:0]) * (SPLIT + PSS_THR_W)'(l0_factor_q);
      l1_high_q <= PSS_CMP_W'(l0_window_q[PSS_BSUM_W-1:SPLIT]) * PSS_CMP_W'(l0_factor_q);
      l1_window_q <= l0_window_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_next_q  <= '0;
      window_next_q <= '0;
    end else if (pss_clear) begin
      level_next_q  <= '0;
      window_next_q <= '0;
    end else if (l1_valid_q) begin
      level_next_q  <= (l1_high_q << SPLIT) + PSS_CMP_W'(l1_low_q);
      window_next_q <= l1_window_q;
    end
  end

  // Keep the best allowed metric of the sample
  typedef struct packed {
    logic                        set;
    logic [1:0]                  n_id2;
    logic signed [PSS_HYP_W-1:0] cfo_hyp;
    logic [PSS_METRIC_W-1:0]     metric;
  } cand_t;

  logic  metric_first;
  logic  metric_last;
  logic  metric_allowed;
  cand_t cand_base;
  cand_t cand_next;
  cand_t cand_q;

  assign metric_first = (comb_det_metric.n_id2 == 2'd0) && (comb_det_metric.cfo_hyp == -3'sd2);
  assign metric_last = (comb_det_metric.n_id2 == 2'd2) && (comb_det_metric.cfo_hyp == 3'sd2);
  assign metric_allowed = restricted_q ? (restricted_id_q == comb_det_metric.n_id2)
      : ((top_det_cfg.n_id2_sel == 2'd3) || (top_det_cfg.n_id2_sel == comb_det_metric.n_id2));
  assign hold_pop = comb_det_valid && metric_first;
  assign cand_base = metric_first ? '0 : cand_q;

  always_comb begin
    cand_next = cand_base;
    if (metric_allowed && (!cand_base.set || (comb_det_metric.metric > cand_base.metric))) begin
      cand_next.set     = 1'b1;
      cand_next.n_id2   = comb_det_metric.n_id2;
      cand_next.cfo_hyp = comb_det_metric.cfo_hyp;
      cand_next.metric  = comb_det_metric.metric;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_q <= '0;
    end else if (pss_clear) begin
      cand_q <= '0;
    end else if (comb_det_valid) begin
      cand_q <= cand_next;
    end
  end

  logic         e0_valid_q;
  cand_t        e0_cand_q;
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
      e0_cand_q <= cand_next;
      e0_j_q    <= comb_det_metric.j;
    end
  end

  // Compare with the sample's level and follow the peak window
  logic                    armed;
  logic                    passes;
  logic                    open_q;
  logic  [PSS_BLOCK_W-1:0] window_count_q;
  cand_t                   best_q;
  logic  [           31:0] best_j_q;
  logic  [PSS_LEVEL_W-1:0] best_level_q;
  logic                    better;
  logic                    window_close;

  assign armed = (e0_j_q >= PSS_ARM);
  assign passes = e0_cand_q.set && ((PSS_CMP_W'(e0_cand_q.metric) << PSS_THR_SHIFT) > level_next_q);
  assign better = e0_cand_q.set && (!best_q.set || (e0_cand_q.metric > best_q.metric));
  assign window_close = open_q && !better && (window_count_q == PSS_BLOCK_W'(PSS_WINDOW - 2));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q          <= 1'b0;
      window_count_q  <= '0;
      best_q          <= '0;
      best_j_q        <= '0;
      best_level_q    <= '0;
      restricted_q    <= 1'b0;
      restricted_id_q <= '0;
    end else if (pss_clear) begin
      open_q          <= 1'b0;
      window_count_q  <= '0;
      best_q          <= '0;
      best_j_q        <= '0;
      best_level_q    <= '0;
      restricted_q    <= 1'b0;
      restricted_id_q <= '0;
    end else if (e0_valid_q) begin
      if (!open_q) begin
        if (armed && passes) begin
          open_q         <= 1'b1;
          window_count_q <= '0;
          best_q         <= e0_cand_q;
          best_j_q       <= e0_j_q;
          best_level_q   <= window_next_q;
        end
      end else if (better) begin
        best_q         <= e0_cand_q;
        best_j_q       <= e0_j_q;
        best_level_q   <= window_next_q;
        window_count_q <= '0;
      end else if (window_close) begin
        open_q <= 1'b0;
        if (!restricted_q) begin
          restricted_q    <= 1'b1;
          restricted_id_q <= best_q.n_id2;
        end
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
      pss_srch_tick_valid <= e0_valid_q && !pss_clear;
      pss_srch_det_valid  <= e0_valid_q && window_close && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (e0_valid_q) begin
      pss_srch_tick.at      <= top_det_start + (e0_j_q << top_det_decim_log2);
      pss_srch_tick.metric  <= e0_cand_q.metric;
      pss_srch_tick.n_id2   <= e0_cand_q.n_id2;
      pss_srch_tick.cfo_hyp <= e0_cand_q.cfo_hyp;
    end
    if (e0_valid_q && window_close) begin
      pss_srch_det.pss_at  <= top_det_start + ((best_j_q - PSS_PEAK_BACK) << top_det_decim_log2);
      pss_srch_det.n_id2   <= best_q.n_id2;
      pss_srch_det.cfo_hyp <= best_q.cfo_hyp;
      pss_srch_det.metric  <= best_q.metric;
      pss_srch_det.level   <= best_level_q;
    end
  end

endmodule
