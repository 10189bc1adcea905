// PBCH DMRS correlation over the SSB index hypotheses

module pxo_sss_dmrs
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic proc_dmrs_sss_update,
    input logic proc_dmrs_sss_best,
    input logic proc_dmrs_hyp_start,
    input logic proc_dmrs_hyp_skip,
    input logic proc_dmrs_hyp_read,
    input logic proc_dmrs_hyp_wait,
    input logic proc_dmrs_hyp_rotate,
    input logic proc_dmrs_hyp_round,
    input logic proc_dmrs_hyp_accumulate,
    input logic proc_dmrs_hyp_block,
    input logic proc_dmrs_hyp_end,
    input logic proc_dmrs_coarse_start,
    input logic proc_dmrs_coarse_skip,
    input logic proc_dmrs_coarse_next,
    input logic proc_dmrs_coarse_accumulate,
    input logic proc_dmrs_restart,

    input logic [        1:0] proc_dmrs_n_id2,
    input logic [N_ID1_W-1:0] proc_dmrs_best_n,
    input logic [N_ID1_W-1:0] proc_dmrs_lane_id,
    input logic [PHASE_W-1:0] proc_dmrs_rotate_step,

    input ant_vec_t              corr_dmrs_re,
    input logic signed [G_W-1:0] corr_dmrs_g_re,
    input logic signed [G_W-1:0] corr_dmrs_g_im,

    output logic   [PBCH_RE_W-1:0] dmrs_proc_m,
    output logic   [    SYM_W-1:0] dmrs_proc_sym,
    output logic   [     SC_W-1:0] dmrs_proc_k,
    output logic   [          9:0] dmrs_proc_skip,
    output logic   [SSB_HYP_W-1:0] dmrs_proc_hyp,
    output logic   [          2:0] dmrs_proc_block_count,
    output logic   [          2:0] dmrs_proc_block_step,
    output logic   [SSB_HYP_W-1:0] dmrs_proc_best_i,
    output logic   [      T_W-1:0] dmrs_proc_best_t,
    output logic   [  T_SUM_W-1:0] dmrs_proc_total_t,
    output logic                   dmrs_proc_coarse_in_range,
    output sss_z_t                 dmrs_proc_v,
    output logic   [    SEQ_W-1:0] dmrs_corr_pss_idx
);

  typedef struct packed {
    logic signed [W_W-1:0] im;
    logic signed [W_W-1:0] re;
  } w_t;

  logic [SSB_HYP_W-1:0] best_i_q;
  logic                 coarse_in_range;

  // PBCH DMRS position of RE m: symbol 1, 2 or 3 and subcarrier
  logic [PBCH_RE_W-1:0] dmrs_m_q;
  logic [    SYM_W-1:0] dmrs_sym;
  logic [     SC_W-1:0] dmrs_k;
  logic [          9:0] n_id_q;
  logic [          1:0] nu;

  assign nu = n_id_q[1:0];

  always_comb begin
    if (dmrs_m_q < 8'd60) begin
      dmrs_sym = SYM_W'(SSB_FIRST_SYM + 1);
      dmrs_k   = SC_W'(4 * 32'(dmrs_m_q)) + SC_W'(nu);
    end else if (dmrs_m_q < 8'd72) begin
      dmrs_sym = SYM_W'(SSB_FIRST_SYM + 2);
      dmrs_k   = SC_W'(4 * (32'(dmrs_m_q) - 60)) + SC_W'(nu);
    end else if (dmrs_m_q < 8'd84) begin
      dmrs_sym = SYM_W'(SSB_FIRST_SYM + 2);
      dmrs_k   = SC_W'(192 + 4 * (32'(dmrs_m_q) - 72)) + SC_W'(nu);
    end else begin
      dmrs_sym = SYM_W'(SSB_FIRST_SYM + 3);
      dmrs_k   = SC_W'(4 * (32'(dmrs_m_q) - 84)) + SC_W'(nu);
    end
  end

  // PBCH DMRS Gold sequence, two bits per step
  logic [   GOLD_W-1:0] gold_x1_q;
  logic [   GOLD_W-1:0] gold_x2_q;
  logic [   GOLD_W-1:0] gold_x1_next;
  logic [   GOLD_W-1:0] gold_x2_next;
  logic [          1:0] gold_bits;
  logic [          9:0] skip_q;
  logic [SSB_HYP_W-1:0] hyp_q;
  logic [         30:0] cinit;
  logic [SSB_HYP_W-1:0] cinit_hyp;
  logic                 gold_step;

  always_comb begin
    gold_x1_next = gold_x1_q;
    gold_x2_next = gold_x2_q;
    for (int unsigned k = 0; k < 2; k++) begin
      gold_bits[k] = gold_x1_next[0] ^ gold_x2_next[0];
      gold_x1_next = {gold_x1_next[3] ^ gold_x1_next[0], gold_x1_next[GOLD_W-1:1]};
      gold_x2_next = {
        gold_x2_next[3] ^ gold_x2_next[2] ^ gold_x2_next[1] ^ gold_x2_next[0],
        gold_x2_next[GOLD_W-1:1]
      };
    end
  end

  assign cinit_hyp = proc_dmrs_coarse_start ? best_i_q : hyp_q;
  assign cinit = 31'((32'(cinit_hyp) + 1) * (32'(n_id_q >> 2) + 1) * 2048
      + (32'(cinit_hyp) + 1) * 64 + 32'(n_id_q[1:0]));
  assign gold_step = proc_dmrs_hyp_skip || proc_dmrs_hyp_accumulate || proc_dmrs_coarse_skip
      || proc_dmrs_coarse_accumulate || (proc_dmrs_coarse_next && !coarse_in_range);

  always_ff @(posedge clk) begin
    if (proc_dmrs_hyp_start || proc_dmrs_coarse_start) begin
      gold_x1_q <= GOLD_W'(1);
      gold_x2_q <= cinit;
    end else if (gold_step) begin
      gold_x1_q <= gold_x1_next;
      gold_x2_q <= gold_x2_next;
    end
  end

  // Block sums and squares of the DMRS correlation
  w_t               w_q           [   N_ANT];
  logic [2*W_W-1:0] w_sq_re_q;
  logic [2*W_W-1:0] w_sq_im_q;
  logic [      2:0] block_step_q;
  logic [      2:0] block_count_q;
  logic [  T_W-1:0] t_burst_q;
  logic [  T_W-1:0] t_acc_q       [SSB_HYPS];
  logic [    T_W:0] t_sum;
  logic [  T_W-1:0] t_new;
  logic [  T_W-1:0] best_t_q;
  logic [  2*W_W:0] w_mag;

  assign w_mag = (2 * W_W + 1)'(w_sq_re_q) + (2 * W_W + 1)'(w_sq_im_q);
  assign t_sum = (T_W + 1)'(t_acc_q[hyp_q]) + (T_W + 1)'(t_burst_q);
  assign t_new = proc_dmrs_restart ? t_burst_q : (t_sum[T_W] ? '1 : t_sum[T_W-1:0]);

  // Phase of RE j of a block, j times the back-off step
  logic [PHASE_W-1:0] phase_q;

  always_ff @(posedge clk) begin
    if (proc_dmrs_hyp_start) begin
      phase_q <= '0;
    end else if (proc_dmrs_hyp_accumulate) begin
      phase_q <= (block_count_q == 3'(DMRS_BLOCK - 1)) ? '0 : phase_q + proc_dmrs_rotate_step;
    end
  end

  // Look up the rotation and map its quadrant
  logic signed [SAMPLE_W-1:0] table_cos;
  logic signed [SAMPLE_W-1:0] table_sin;
  logic        [         1:0] quadrant_q;
  logic signed [SAMPLE_W-1:0] rotate_cos_q;
  logic signed [SAMPLE_W-1:0] rotate_sin_q;

  pxo_sincos_rom u_sincos (
      .clk    (clk),
      .rd_en  (proc_dmrs_hyp_read),
      .rd_addr(phase_q[PHASE_W-3:0]),
      .rd_cos (table_cos),
      .rd_sin (table_sin)
  );

  always_ff @(posedge clk) begin
    if (proc_dmrs_hyp_read) begin
      quadrant_q <= phase_q[PHASE_W-1:PHASE_W-2];
    end
    if (proc_dmrs_hyp_wait) begin
      case (quadrant_q)
        2'd0: begin
          rotate_cos_q <= table_cos;
          rotate_sin_q <= table_sin;
        end
        2'd1: begin
          rotate_cos_q <= -table_sin;
          rotate_sin_q <= table_cos;
        end
        2'd2: begin
          rotate_cos_q <= -table_cos;
          rotate_sin_q <= -table_sin;
        end
        default: begin
          rotate_cos_q <= table_sin;
          rotate_sin_q <= -table_cos;
        end
      endcase
    end
  end

  // Turn the RE back by the back-off, Y (C + jS)
  logic signed [2*SAMPLE_W-1:0] rotate_prod_q[N_ANT] [4];
  logic signed [  2*SAMPLE_W:0] rotate_sum_re[N_ANT];
  logic signed [  2*SAMPLE_W:0] rotate_sum_im[N_ANT];
  logic signed [       R_W-1:0] rotated_re_q [N_ANT];
  logic signed [       R_W-1:0] rotated_im_q [N_ANT];

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      rotate_sum_re[a] = (2 * SAMPLE_W + 1)'(rotate_prod_q[a][0])
          - (2 * SAMPLE_W + 1)'(rotate_prod_q[a][1]) + (2 * SAMPLE_W + 1)'(1 << (R_SHIFT - 1));
      rotate_sum_im[a] = (2 * SAMPLE_W + 1)'(rotate_prod_q[a][2])
          + (2 * SAMPLE_W + 1)'(rotate_prod_q[a][3]) + (2 * SAMPLE_W + 1)'(1 << (R_SHIFT - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (proc_dmrs_hyp_rotate) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        rotate_prod_q[a][0] <= corr_dmrs_re[a].re * rotate_cos_q;
        rotate_prod_q[a][1] <= corr_dmrs_re[a].im * rotate_sin_q;
        rotate_prod_q[a][2] <= corr_dmrs_re[a].im * rotate_cos_q;
        rotate_prod_q[a][3] <= corr_dmrs_re[a].re * rotate_sin_q;
      end
    end
    if (proc_dmrs_hyp_round) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        rotated_re_q[a] <= R_W'(rotate_sum_re[a] >>> R_SHIFT);
        rotated_im_q[a] <= R_W'(rotate_sum_im[a] >>> R_SHIFT);
      end
    end
  end

  // Coarse phase between the PSS and the DMRS of symbol 1
  logic   [SEQ_W-1:0] coarse_offset;
  logic   [  SEQ_W:0] coarse_index;
  logic   [SEQ_W-1:0] coarse_pss_idx;
  sss_z_t             v_burst_q;

  assign coarse_in_range = (dmrs_k >= SC_W'(SEQ_FIRST_SC))
      && (dmrs_k < SC_W'(SEQ_FIRST_SC + SEQ_LEN));
  assign coarse_offset = SEQ_W'(dmrs_k - SC_W'(SEQ_FIRST_SC));
  assign coarse_index = (SEQ_W + 1)'(coarse_offset) + (SEQ_W + 1)'(43 * 32'(proc_dmrs_n_id2));
  assign coarse_pss_idx = (coarse_index >= (SEQ_W + 1)'(SEQ_LEN))
      ? SEQ_W'(coarse_index - (SEQ_W + 1)'(SEQ_LEN)) : SEQ_W'(coarse_index);

  assign dmrs_proc_m = dmrs_m_q;
  assign dmrs_proc_sym = dmrs_sym;
  assign dmrs_proc_k = dmrs_k;
  assign dmrs_proc_skip = skip_q;
  assign dmrs_proc_hyp = hyp_q;
  assign dmrs_proc_block_count = block_count_q;
  assign dmrs_proc_block_step = block_step_q;
  assign dmrs_proc_best_i = best_i_q;
  assign dmrs_proc_best_t = best_t_q;

  // Sum the accumulated metrics of the eight hypotheses a cycle after each is written
  logic               t_added_q;
  logic               t_first_q;
  logic [    T_W-1:0] t_written_q;
  logic [T_SUM_W-1:0] t_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      t_added_q <= 1'b0;
    end else begin
      t_added_q <= proc_dmrs_hyp_end;
    end
  end

  always_ff @(posedge clk) begin
    if (proc_dmrs_hyp_end) begin
      t_written_q <= t_new;
      t_first_q   <= (hyp_q == '0);
    end
    if (t_added_q) begin
      t_total_q <= (t_first_q ? '0 : t_total_q) + T_SUM_W'(t_written_q);
    end
  end

  assign dmrs_proc_total_t = t_total_q;
  assign dmrs_proc_coarse_in_range = coarse_in_range;
  assign dmrs_proc_v = v_burst_q;
  assign dmrs_corr_pss_idx = coarse_pss_idx;

  // Walk the PBCH DMRS hypotheses and REs
  always_ff @(posedge clk) begin
    if (proc_dmrs_sss_update) begin
      n_id_q <= 10'(3 * 32'(proc_dmrs_best_n) + 32'(proc_dmrs_n_id2));
      hyp_q  <= '0;
      if (proc_dmrs_sss_best) begin
        n_id_q <= 10'(3 * 32'(proc_dmrs_lane_id) + 32'(proc_dmrs_n_id2));
      end
    end
    if (proc_dmrs_hyp_start || proc_dmrs_coarse_start) begin
      skip_q        <= '0;
      dmrs_m_q      <= '0;
      block_count_q <= '0;
      t_burst_q     <= '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        w_q[a] <= '0;
      end
    end
    if (proc_dmrs_hyp_skip || proc_dmrs_coarse_skip) begin
      skip_q <= skip_q + 1'b1;
    end
    if (proc_dmrs_coarse_accumulate || (proc_dmrs_coarse_next && !coarse_in_range)) begin
      dmrs_m_q <= dmrs_m_q + 1'b1;
    end
    if (proc_dmrs_hyp_accumulate) begin
      dmrs_m_q      <= dmrs_m_q + 1'b1;
      block_count_q <= (block_count_q == 3'(DMRS_BLOCK - 1)) ? '0 : block_count_q + 1'b1;
      block_step_q  <= '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        // R conj(rho), rho = (1 - 2c0) + j (1 - 2c1)
        w_q[a].re <= w_q[a].re + (gold_bits[0] ? -W_W'(rotated_re_q[a]) : W_W'(rotated_re_q[a]))
            + (gold_bits[1] ? -W_W'(rotated_im_q[a]) : W_W'(rotated_im_q[a]));
        w_q[a].im <= w_q[a].im + (gold_bits[0] ? -W_W'(rotated_im_q[a]) : W_W'(rotated_im_q[a]))
            - (gold_bits[1] ? -W_W'(rotated_re_q[a]) : W_W'(rotated_re_q[a]));
      end
    end
    if (proc_dmrs_hyp_block) begin
      block_step_q <= block_step_q + 1'b1;
      if (block_step_q < 3'd4) begin
        w_sq_re_q <= $unsigned(
            (2 * W_W)'(w_q[block_step_q[1:0]].re) * (2 * W_W)'(w_q[block_step_q[1:0]].re)
        );
        w_sq_im_q <= $unsigned(
            (2 * W_W)'(w_q[block_step_q[1:0]].im) * (2 * W_W)'(w_q[block_step_q[1:0]].im)
        );
      end
      if (block_step_q != 3'd0) begin
        t_burst_q <= t_burst_q + T_W'((w_mag + (2 * W_W + 1)'(32'd1 << (S_SHIFT - 1))) >> S_SHIFT);
      end
      if (block_step_q == 3'd4) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          w_q[a] <= '0;
        end
      end
    end
    if (proc_dmrs_hyp_end) begin
      t_acc_q[hyp_q] <= t_new;
      if ((hyp_q == '0) || (t_new > best_t_q)) begin
        best_t_q <= t_new;
        best_i_q <= hyp_q;
      end
      hyp_q <= hyp_q + 1'b1;
    end
  end

  // Sum the coarse phase of the burst, P conj(rho)
  always_ff @(posedge clk) begin
    if (proc_dmrs_coarse_start) begin
      v_burst_q <= '0;
    end
    if (proc_dmrs_coarse_accumulate) begin
      v_burst_q.re <= v_burst_q.re + (gold_bits[0] ? -Z_W'(corr_dmrs_g_re) : Z_W'(corr_dmrs_g_re))
          + (gold_bits[1] ? -Z_W'(corr_dmrs_g_im) : Z_W'(corr_dmrs_g_im));
      v_burst_q.im <= v_burst_q.im + (gold_bits[0] ? -Z_W'(corr_dmrs_g_im) : Z_W'(corr_dmrs_g_im))
          - (gold_bits[1] ? -Z_W'(corr_dmrs_g_re) : Z_W'(corr_dmrs_g_re));
    end
  end

endmodule
