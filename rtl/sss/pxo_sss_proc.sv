// SSS and PBCH DMRS detection of one burst

module pxo_sss_proc
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                 srch_clear,
    input logic      [SC_W-1:0] ctl_ssb_center,
    input logic                 ctl_ssb_half,
    input fft_size_e            ctl_fft_size,
    input logic      [     8:0] ctl_backoff,

    input logic            seq_proc_start,
    input logic            seq_proc_drop,
    input abs_slot_t       seq_proc_slot,
    input logic            seq_proc_first,
    input logic      [1:0] seq_proc_n_id2,

    input reb_sym_table_t reb_sym_table,

    output logic                srch_dmrs_rd_valid,
    output reb_pos_t            srch_dmrs_rd_pos,
    output logic     [SC_W-1:0] srch_dmrs_rd_sc,
    input  logic                dmrs_srch_rd_ready,
    input  logic                dmrs_srch_rd_valid,
    input  ant_vec_t            dmrs_srch_rd_data,

    output logic         proc_seq_busy,
    output logic         proc_seq_waiting,
    output logic         proc_seq_done,
    output srch_result_t proc_seq_result
);

  typedef enum logic [5:0] {
    P_IDLE,
    P_WAIT,
    S_READ_PSS,
    S_WAIT_PSS,
    S_READ_SSS,
    S_WAIT_SSS,
    S_PRODUCT,
    S_SUM,
    S_ROUND,
    S_ACCUMULATE,
    S_SELECT,
    S_SQUARE,
    S_SQUARE_SUM,
    S_FETCH,
    S_UPDATE,
    B_START,
    B_SKIP,
    B_READ,
    B_WAIT,
    B_ROTATE,
    B_ROUND,
    B_ACCUMULATE,
    B_BLOCK,
    B_HYP_END,
    C_START,
    C_SKIP,
    C_NEXT,
    C_READ_PSS,
    C_WAIT_PSS,
    C_READ_DMRS,
    C_WAIT_DMRS,
    C_PRODUCT,
    C_SUM,
    C_ROUND,
    C_ACCUMULATE,
    F_FREQ,
    F_WAIT,
    F_DONE
  } proc_state_e;

  proc_state_e                 state_q;
  logic        [SSB_HYP_W-1:0] best_i_q;
  logic                        coarse_in_range;

  // Burst parameters
  abs_slot_t                   slot_q;
  logic                        first_q;
  logic        [          1:0] n_id2_q;
  logic        [     SC_W-1:0] base_sc;
  logic        [  PHASE_W-1:0] rotate_step_q;

  assign base_sc = ctl_ssb_center - SC_W'(SSB_REF_SC);

  // Wait for the four SSB symbols of the slot
  logic ssb_written;

  always_comb begin
    ssb_written = 1'b1;
    for (int unsigned l = SSB_FIRST_SYM; l < SSB_FIRST_SYM + 4; l++) begin
      if (!reb_sym_table[pxo_reb_pos(
              slot_q, SYM_W'(l)
          )].written || (reb_sym_table[pxo_reb_pos(
              slot_q, SYM_W'(l)
          )].abs_slot != slot_q)) begin
        ssb_written = 1'b0;
      end
    end
  end

  // SSS correlation
  logic        [SSS_PASS_W-1:0] pass_q;
  logic        [     SEQ_W-1:0] seq_m_q;
  logic        [SSS_LANE_W-1:0] lane_q;
  logic        [   N_ID1_W-1:0] lane_id;
  sss_x_t                       lane_x;
  logic        [       S_W-1:0] s_burst_q;
  ant_vec_t                     sss_re_q;
  logic signed [       G_W-1:0] g_re_q;
  logic signed [       G_W-1:0] g_im_q;

  // PBCH DMRS correlation
  logic        [ PBCH_RE_W-1:0] dmrs_m_q;
  logic        [     SYM_W-1:0] dmrs_sym;
  logic        [      SC_W-1:0] dmrs_k;
  logic        [           9:0] skip_q;
  logic        [ SSB_HYP_W-1:0] hyp_q;
  logic        [           2:0] block_count_q;
  logic        [           2:0] block_step_q;
  logic        [       T_W-1:0] best_t_q;
  logic        [     SEQ_W-1:0] coarse_pss_idx;
  sss_z_t                       v_burst_q;

  // Read request
  logic                         read_valid_q;
  logic        [     SYM_W-1:0] read_sym_q;
  logic        [      SC_W-1:0] read_sc_q;

  assign srch_dmrs_rd_valid = read_valid_q;
  assign srch_dmrs_rd_pos   = pxo_reb_pos(slot_q, read_sym_q);
  assign srch_dmrs_rd_sc    = read_sc_q;

  // Accumulated SSS metrics
  logic                 s_we;
  logic   [N_ID1_W-1:0] s_waddr;
  logic   [    S_W-1:0] s_wdata;
  logic                 s_re;
  logic   [N_ID1_W-1:0] s_raddr;
  logic   [    S_W-1:0] s_rdata;
  logic   [    S_W-1:0] s_new;
  logic   [      S_W:0] s_sum;
  logic   [    S_W-1:0] best_s_q;
  logic   [N_ID1_W-1:0] best_n_q;
  sss_x_t               best_x_q;
  logic                 best_set_q;

  assign s_sum   = (S_W + 1)'(s_rdata) + (S_W + 1)'(s_burst_q);
  assign s_new   = first_q ? s_burst_q : (s_sum[S_W] ? '1 : s_sum[S_W-1:0]);
  assign s_re    = (state_q == S_FETCH);
  assign s_raddr = lane_id;
  assign s_we    = (state_q == S_UPDATE);
  assign s_waddr = lane_id;
  assign s_wdata = s_new;

  pxo_rf_1r1w #(
      .DEPTH(N_ID1_COUNT),
      .WIDTH(S_W)
  ) u_s_acc (
      .clk  (clk),
      .rst_n(rst_n),
      .we   (s_we),
      .waddr(s_waddr),
      .wdata(s_wdata),
      .re   (s_re),
      .raddr(s_raddr),
      .rdata(s_rdata)
  );

  // Restart the sums when N_ID(1) or the SSB index changed
  logic                        restart_q;
  logic        [  N_ID1_W-1:0] n_prev_q;
  logic        [SSB_HYP_W-1:0] i_prev_q;
  logic                        restart_v;
  logic                        freq_proc_done;
  logic signed [         15:0] freq_proc_frac;

  assign restart_v = restart_q || (best_i_q != i_prev_q);

  pxo_sss_freq u_freq (
      .clk                (clk),
      .rst_n              (rst_n),
      .srch_clear         (srch_clear),
      .ctl_ssb_half       (ctl_ssb_half),
      .proc_freq_start    (state_q == F_FREQ),
      .proc_freq_restart_z(restart_q),
      .proc_freq_restart_v(restart_v),
      .proc_freq_x        (best_x_q),
      .proc_freq_v        (v_burst_q),
      .freq_proc_done     (freq_proc_done),
      .freq_proc_frac     (freq_proc_frac)
  );

  // Sum of the accumulated SSS metrics of the burst, and the share of the winner
  logic [S_SUM_W-1:0] s_total_q;
  logic [S_SUM_W-1:0] best_share_q;
  logic               share_pass_q;

  // Add each written metric a cycle later, off the path from the register file
  logic               s_added_q;
  logic [    S_W-1:0] s_written_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s_added_q <= 1'b0;
    end else begin
      s_added_q <= (state_q == S_UPDATE);
    end
  end

  always_ff @(posedge clk) begin
    if (state_q == S_UPDATE) begin
      s_written_q <= s_new;
    end
    if (state_q == P_WAIT) begin
      s_total_q <= '0;
    end else if (s_added_q) begin
      s_total_q <= s_total_q + S_SUM_W'(s_written_q);
    end
    if (state_q == F_FREQ) begin
      best_share_q <= S_SUM_W'(best_s_q) * S_SUM_W'(S_SHARE);
    end
    if (state_q == F_WAIT) begin
      share_pass_q <= (best_share_q > s_total_q);
    end
  end

  // Share of the winning DMRS hypothesis, 16 T > 3 x the sum
  logic [     T_SUM_W-1:0] total_t;
  logic [PBCH_SHARE_W-1:0] pbch_best_q;
  logic [PBCH_SHARE_W-1:0] pbch_total_q;
  logic                    pbch_pass_q;

  always_ff @(posedge clk) begin
    if (state_q == F_FREQ) begin
      pbch_best_q  <= PBCH_SHARE_W'(best_t_q) << 4;
      pbch_total_q <= PBCH_SHARE_W'(total_t) + (PBCH_SHARE_W'(total_t) << 1);
    end
    if (state_q == F_WAIT) begin
      pbch_pass_q <= (pbch_best_q > pbch_total_q);
    end
  end

  // Step the controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q         <= P_IDLE;
      read_valid_q    <= 1'b0;
      proc_seq_done   <= 1'b0;
      restart_q       <= 1'b1;
      n_prev_q        <= '0;
      i_prev_q        <= '0;
      best_set_q      <= 1'b0;
      proc_seq_result <= '0;
    end else if (srch_clear) begin
      state_q         <= P_IDLE;
      read_valid_q    <= 1'b0;
      proc_seq_done   <= 1'b0;
      restart_q       <= 1'b1;
      n_prev_q        <= '0;
      i_prev_q        <= '0;
      best_set_q      <= 1'b0;
      proc_seq_result <= '0;
    end else begin
      proc_seq_done <= 1'b0;
      case (state_q)
        P_IDLE: begin
          if (seq_proc_start) begin
            state_q <= P_WAIT;
          end
        end

        P_WAIT: begin
          if (seq_proc_drop) begin
            state_q <= P_IDLE;
          end else if (ssb_written) begin
            state_q    <= S_READ_PSS;
            best_set_q <= 1'b0;
          end
        end

        // Read the PSS RE, then the SSS RE, of subcarrier 56 + m
        S_READ_PSS: begin
          if (!read_valid_q) begin
            read_valid_q <= 1'b1;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= S_WAIT_PSS;
          end
        end

        S_WAIT_PSS: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= S_READ_SSS;
          end
        end

        S_READ_SSS: begin
          if (!read_valid_q) begin
            read_valid_q <= 1'b1;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= S_WAIT_SSS;
          end
        end

        S_WAIT_SSS: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= S_PRODUCT;
          end
        end

        S_PRODUCT: state_q <= S_SUM;
        S_SUM: state_q <= S_ROUND;
        S_ROUND: state_q <= S_ACCUMULATE;

        S_ACCUMULATE: begin
          if (seq_m_q == SEQ_W'(SEQ_LEN - 1)) begin
            state_q <= S_SELECT;
          end else begin
            state_q <= S_READ_PSS;
          end
        end

        // Select, square, fetch and update one lane's metric
        S_SELECT: state_q <= S_SQUARE;
        S_SQUARE: state_q <= S_SQUARE_SUM;
        S_SQUARE_SUM: state_q <= S_FETCH;
        S_FETCH: state_q <= S_UPDATE;

        S_UPDATE: begin
          if (!best_set_q || (s_new > best_s_q)) begin
            best_set_q <= 1'b1;
          end
          if (lane_q != SSS_LANE_W'(SSS_LANES - 1)) begin
            state_q <= S_SELECT;
          end else if (pass_q != SSS_PASS_W'(SSS_PASSES - 1)) begin
            state_q <= S_READ_PSS;
          end else begin
            state_q <= B_START;
          end
        end

        // Start a PBCH DMRS hypothesis, restarting the sums when N_ID(1) changed
        B_START: begin
          state_q <= B_SKIP;
          if (best_n_q != n_prev_q) begin
            restart_q <= 1'b1;
          end
        end

        B_SKIP: begin
          if (skip_q == 10'(GOLD_SKIP / 2 - 1)) begin
            state_q <= B_READ;
          end
        end

        B_READ: begin
          if (!read_valid_q) begin
            read_valid_q <= 1'b1;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= B_WAIT;
          end
        end

        B_WAIT: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= B_ROTATE;
          end
        end

        B_ROTATE: state_q <= B_ROUND;
        B_ROUND:  state_q <= B_ACCUMULATE;

        B_ACCUMULATE: begin
          if (block_count_q == 3'(DMRS_BLOCK - 1)) begin
            state_q <= B_BLOCK;
          end else begin
            state_q <= B_READ;
          end
        end

        B_BLOCK: begin
          if (block_step_q == 3'd4) begin
            if (dmrs_m_q == PBCH_RE_W'(DMRS_RES)) begin
              state_q <= B_HYP_END;
            end else begin
              state_q <= B_READ;
            end
          end
        end

        B_HYP_END: begin
          if (hyp_q == SSB_HYP_W'(SSB_HYPS - 1)) begin
            state_q <= C_START;
          end else begin
            state_q <= B_START;
          end
        end

        // Walk the DMRS of symbol 1 with the chosen SSB index, reading the PSS and the DMRS RE
        // where the PSS has the channel
        C_START: state_q <= C_SKIP;

        C_SKIP: begin
          if (skip_q == 10'(GOLD_SKIP / 2 - 1)) begin
            state_q <= C_NEXT;
          end
        end

        C_NEXT: begin
          if (coarse_in_range) begin
            state_q <= C_READ_PSS;
          end else if (dmrs_m_q == PBCH_RE_W'(COARSE_RES - 1)) begin
            state_q <= F_FREQ;
          end
        end

        C_READ_PSS: begin
          if (!read_valid_q) begin
            read_valid_q <= 1'b1;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= C_WAIT_PSS;
          end
        end

        C_WAIT_PSS: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= C_READ_DMRS;
          end
        end

        C_READ_DMRS: begin
          if (!read_valid_q) begin
            read_valid_q <= 1'b1;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= C_WAIT_DMRS;
          end
        end

        C_WAIT_DMRS: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= C_PRODUCT;
          end
        end

        C_PRODUCT: state_q <= C_SUM;
        C_SUM: state_q <= C_ROUND;
        C_ROUND: state_q <= C_ACCUMULATE;

        C_ACCUMULATE: begin
          if (dmrs_m_q == PBCH_RE_W'(COARSE_RES - 1)) begin
            state_q <= F_FREQ;
          end else begin
            state_q <= C_NEXT;
          end
        end

        // Accumulate the phases over the bursts and find the offset
        F_FREQ: state_q <= F_WAIT;

        F_WAIT: begin
          if (freq_proc_done) begin
            state_q <= F_DONE;
          end
        end

        F_DONE: begin
          state_q                     <= P_IDLE;
          proc_seq_done               <= 1'b1;
          restart_q                   <= 1'b0;
          n_prev_q                    <= best_n_q;
          i_prev_q                    <= best_i_q;
          proc_seq_result.n_id1       <= best_n_q;
          proc_seq_result.ssb_idx     <= best_i_q;
          proc_seq_result.sss_metric  <= best_s_q;
          proc_seq_result.pbch_metric <= best_t_q;
          proc_seq_result.cfo_frac    <= freq_proc_frac;
          proc_seq_result.sss_pass    <= share_pass_q;
          proc_seq_result.pbch_pass   <= pbch_pass_q;
        end

        default: state_q <= P_IDLE;
      endcase
    end
  end

  // Load the read address with its request
  // The address stays out of the reset block above. A register without a reset value there is
  // held through its enable in reset, which puts rst_n into the address logic.
  always_ff @(posedge clk) begin
    if (!srch_clear && !read_valid_q) begin
      if (state_q == S_READ_PSS) begin
        read_sym_q <= SYM_W'(SSB_FIRST_SYM);
        read_sc_q  <= base_sc + SC_W'(SEQ_FIRST_SC) + SC_W'(seq_m_q);
      end else if (state_q == S_READ_SSS) begin
        read_sym_q <= SYM_W'(SSB_FIRST_SYM + 2);
      end else if (state_q == B_READ) begin
        read_sym_q <= dmrs_sym;
        read_sc_q  <= base_sc + dmrs_k;
      end else if (state_q == C_READ_PSS) begin
        read_sym_q <= SYM_W'(SSB_FIRST_SYM);
        read_sc_q  <= base_sc + dmrs_k;
      end else if (state_q == C_READ_DMRS) begin
        read_sym_q <= SYM_W'(SSB_FIRST_SYM + 1);
      end
    end
  end

  assign proc_seq_busy    = (state_q != P_IDLE);
  assign proc_seq_waiting = (state_q == P_WAIT);

  // Take the burst
  always_ff @(posedge clk) begin
    if ((state_q == P_IDLE) && seq_proc_start) begin
      slot_q        <= seq_proc_slot;
      first_q       <= seq_proc_first;
      n_id2_q       <= seq_proc_n_id2;
      rotate_step_q <= PHASE_W'(32'(ctl_backoff) << (3'd5 - 3'(ctl_fft_size)));
    end
  end

  pxo_sss_corr u_corr (
      .clk(clk),
      .proc_corr_wait(state_q == P_WAIT),
      .proc_corr_pss_capture(state_q == S_WAIT_PSS),
      .proc_corr_coarse_capture(state_q == C_WAIT_PSS),
      .proc_corr_re_capture    ((state_q == S_WAIT_SSS) || (state_q == B_WAIT) || (state_q == C_WAIT_DMRS)),
      .proc_corr_product((state_q == S_PRODUCT) || (state_q == C_PRODUCT)),
      .proc_corr_sum((state_q == S_SUM) || (state_q == C_SUM)),
      .proc_corr_round((state_q == S_ROUND) || (state_q == C_ROUND)),
      .proc_corr_accumulate(state_q == S_ACCUMULATE),
      .proc_corr_select(state_q == S_SELECT),
      .proc_corr_square(state_q == S_SQUARE),
      .proc_corr_square_sum(state_q == S_SQUARE_SUM),
      .proc_corr_fetch(state_q == S_FETCH),
      .proc_corr_update(state_q == S_UPDATE),
      .proc_corr_n_id2(n_id2_q),
      .dmrs_corr_pss_idx(coarse_pss_idx),
      .dmrs_srch_rd_valid(dmrs_srch_rd_valid),
      .dmrs_srch_rd_data(dmrs_srch_rd_data),
      .corr_proc_pass(pass_q),
      .corr_proc_lane(lane_q),
      .corr_proc_seq_m(seq_m_q),
      .corr_proc_lane_id(lane_id),
      .corr_proc_lane_x(lane_x),
      .corr_proc_s_burst(s_burst_q),
      .corr_dmrs_re(sss_re_q),
      .corr_dmrs_g_re(g_re_q),
      .corr_dmrs_g_im(g_im_q)
  );

  pxo_sss_dmrs u_dmrs (
      .clk                        (clk),
      .rst_n                      (rst_n),
      .proc_dmrs_sss_update       (state_q == S_UPDATE),
      .proc_dmrs_sss_best         (!best_set_q || (s_new > best_s_q)),
      .proc_dmrs_hyp_start        (state_q == B_START),
      .proc_dmrs_hyp_skip         (state_q == B_SKIP),
      .proc_dmrs_hyp_read         (state_q == B_READ),
      .proc_dmrs_hyp_wait         (state_q == B_WAIT),
      .proc_dmrs_hyp_rotate       (state_q == B_ROTATE),
      .proc_dmrs_hyp_round        (state_q == B_ROUND),
      .proc_dmrs_hyp_accumulate   (state_q == B_ACCUMULATE),
      .proc_dmrs_hyp_block        (state_q == B_BLOCK),
      .proc_dmrs_hyp_end          (state_q == B_HYP_END),
      .proc_dmrs_coarse_start     (state_q == C_START),
      .proc_dmrs_coarse_skip      (state_q == C_SKIP),
      .proc_dmrs_coarse_next      (state_q == C_NEXT),
      .proc_dmrs_coarse_accumulate(state_q == C_ACCUMULATE),
      .proc_dmrs_restart          (restart_q),
      .proc_dmrs_n_id2            (n_id2_q),
      .proc_dmrs_best_n           (best_n_q),
      .proc_dmrs_lane_id          (lane_id),
      .proc_dmrs_rotate_step      (rotate_step_q),
      .corr_dmrs_re               (sss_re_q),
      .corr_dmrs_g_re             (g_re_q),
      .corr_dmrs_g_im             (g_im_q),
      .dmrs_proc_m                (dmrs_m_q),
      .dmrs_proc_sym              (dmrs_sym),
      .dmrs_proc_k                (dmrs_k),
      .dmrs_proc_skip             (skip_q),
      .dmrs_proc_hyp              (hyp_q),
      .dmrs_proc_block_count      (block_count_q),
      .dmrs_proc_block_step       (block_step_q),
      .dmrs_proc_best_i           (best_i_q),
      .dmrs_proc_best_t           (best_t_q),
      .dmrs_proc_total_t          (total_t),
      .dmrs_proc_coarse_in_range  (coarse_in_range),
      .dmrs_proc_v                (v_burst_q),
      .dmrs_corr_pss_idx          (coarse_pss_idx)
  );

  // Keep the running best SSS metric
  always_ff @(posedge clk) begin
    if ((state_q == S_UPDATE) && (!best_set_q || (s_new > best_s_q))) begin
      best_s_q <= s_new;
      best_n_q <= lane_id;
      best_x_q <= lane_x;
    end
  end

endmodule
