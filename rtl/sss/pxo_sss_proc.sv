// SSS and PBCH DMRS detection of one burst

module pxo_sss_proc
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            srch_clear,
    input logic [SC_W-1:0] ctl_ssb_center,
    input logic            ctl_ssb_half,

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

  typedef struct packed {
    logic signed [W_W-1:0] im;
    logic signed [W_W-1:0] re;
  } w_t;

  proc_state_e                 state_q;
  logic        [SSB_HYP_W-1:0] best_i_q;
  logic                        coarse_in_range;

  // Burst parameters
  abs_slot_t                   slot_q;
  logic                        first_q;
  logic        [          1:0] n_id2_q;
  logic        [     SC_W-1:0] base_sc;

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

  // SSS pass and subcarrier counters
  logic [SSS_PASS_W-1:0] pass_q;
  logic [     SEQ_W-1:0] seq_m_q;
  logic [     SEQ_W-1:0] pss_idx_q;
  logic [     SEQ_W-1:0] idx0_q    [SSS_LANES];
  logic [     SEQ_W-1:0] idx1_q    [SSS_LANES];
  logic [SSS_LANE_W-1:0] lane_q;

  function automatic logic [SEQ_W-1:0] seq_next(input logic [SEQ_W-1:0] index);
    return (index == SEQ_W'(SEQ_LEN - 1)) ? '0 : index + 1'b1;
  endfunction

  // Starting indices of each lane's sequences for N_ID(1) = 16 pass + lane
  logic [N_ID1_W-1:0] lane_n_id1[SSS_LANES];
  logic [SEQ_W-1:0] lane_m0[SSS_LANES];
  logic [SEQ_W-1:0] lane_m1[SSS_LANES];
  logic [SSS_PASS_W-1:0] pass_next;

  assign pass_next = (state_q == S_UPDATE) ? pass_q + 1'b1 : '0;

  always_comb begin
    for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
      lane_n_id1[lane] = N_ID1_W'(32'(pass_next) * SSS_LANES + lane);
      lane_m0[lane] = SEQ_W'(5 * 32'(n_id2_q));
      lane_m1[lane] = SEQ_W'(lane_n_id1[lane]);
      if (lane_n_id1[lane] >= 9'd224) begin
        lane_m0[lane] = SEQ_W'(30 + 5 * 32'(n_id2_q));
        lane_m1[lane] = SEQ_W'(lane_n_id1[lane] - 9'd224);
      end else if (lane_n_id1[lane] >= 9'd112) begin
        lane_m0[lane] = SEQ_W'(15 + 5 * 32'(n_id2_q));
        lane_m1[lane] = SEQ_W'(lane_n_id1[lane] - 9'd112);
      end
    end
  end

  // Read request
  logic             read_valid_q;
  logic [SYM_W-1:0] read_sym_q;
  logic [ SC_W-1:0] read_sc_q;

  assign srch_dmrs_rd_valid = read_valid_q;
  assign srch_dmrs_rd_pos   = pxo_reb_pos(slot_q, read_sym_q);
  assign srch_dmrs_rd_sc    = read_sc_q;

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

  // Channel of the PSS symbol and the SSS products
  ant_vec_t pss_re_q;
  ant_vec_t sss_re_q;
  logic signed [2*SAMPLE_W:0] g_prod_q[N_ANT][4];
  logic signed [G_SUM_W-1:0] g_sum_re_q;
  logic signed [G_SUM_W-1:0] g_sum_im_q;
  logic signed [G_W-1:0] g_re_q;
  logic signed [G_W-1:0] g_im_q;
  logic pss_sign_q;

  function automatic logic signed [G_W-1:0] g_round(input logic signed [G_SUM_W-1:0] value);
    logic signed [G_SUM_W-1:0] rounded;
    rounded = (value + G_SUM_W'(1 << (G_SHIFT - 1))) >>> G_SHIFT;
    if (rounded > G_SUM_W'((1 << (G_W - 1)) - 1)) begin
      return G_W'((1 << (G_W - 1)) - 1);
    end
    if (rounded < -G_SUM_W'((1 << (G_W - 1)) - 1)) begin
      return -G_W'((1 << (G_W - 1)) - 1);
    end
    return G_W'(rounded);
  endfunction

  // Correlation of the 16 lanes
  sss_x_t lane_x_q [SSS_LANES];
  logic   lane_sign[SSS_LANES];

  always_comb begin
    for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
      lane_sign[lane] = SSS_X0[idx0_q[lane]] ^ SSS_X1[idx1_q[lane]];
    end
  end

  // Accumulated SSS metrics
  logic                      s_we;
  logic        [N_ID1_W-1:0] s_waddr;
  logic        [    S_W-1:0] s_wdata;
  logic                      s_re;
  logic        [N_ID1_W-1:0] s_raddr;
  logic        [    S_W-1:0] s_rdata;
  sss_x_t                    lane_sel_q;
  logic signed [      X_W:0] sq_high_re_q;
  logic signed [      X_W:0] sq_high_im_q;
  sss_x_t                    sq_cross_q;
  sss_x_t                    sq_low_q;
  logic        [  2*X_W-1:0] sq_re_q;
  logic        [  2*X_W-1:0] sq_im_q;
  logic        [    S_W-1:0] s_burst_q;
  logic        [    S_W-1:0] s_new;
  logic        [      S_W:0] s_sum;
  logic        [N_ID1_W-1:0] lane_id;
  logic        [    S_W-1:0] best_s_q;
  logic        [N_ID1_W-1:0] best_n_q;
  sss_x_t                    best_x_q;
  logic                      best_set_q;

  assign lane_id = N_ID1_W'(32'(pass_q) * SSS_LANES + 32'(lane_q));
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

  assign cinit_hyp = (state_q == C_START) ? best_i_q : hyp_q;
  assign cinit = 31'((32'(cinit_hyp) + 1) * (32'(n_id_q >> 2) + 1) * 2048
      + (32'(cinit_hyp) + 1) * 64 + 32'(n_id_q[1:0]));
  assign gold_step = (state_q == B_SKIP) || (state_q == B_ACCUMULATE) || (state_q == C_SKIP)
      || (state_q == C_ACCUMULATE) || ((state_q == C_NEXT) && !coarse_in_range);

  always_ff @(posedge clk) begin
    if ((state_q == B_START) || (state_q == C_START)) begin
      gold_x1_q <= GOLD_W'(1);
      gold_x2_q <= cinit;
    end else if (gold_step) begin
      gold_x1_q <= gold_x1_next;
      gold_x2_q <= gold_x2_next;
    end
  end

  // Block sums and squares of the DMRS correlation
  w_t                 w_q           [   N_ANT];
  logic [  2*W_W-1:0] w_sq_re_q;
  logic [  2*W_W-1:0] w_sq_im_q;
  logic [        2:0] block_step_q;
  logic [        2:0] block_count_q;
  logic [    T_W-1:0] t_burst_q;
  logic [    T_W-1:0] t_acc_q       [SSB_HYPS];
  logic [      T_W:0] t_sum;
  logic [    T_W-1:0] t_new;
  logic [    T_W-1:0] best_t_q;
  logic               restart_q;
  logic [N_ID1_W-1:0] n_prev_q;
  logic [    2*W_W:0] w_mag;

  assign w_mag = (2 * W_W + 1)'(w_sq_re_q) + (2 * W_W + 1)'(w_sq_im_q);
  assign t_sum = (T_W + 1)'(t_acc_q[hyp_q]) + (T_W + 1)'(t_burst_q);
  assign t_new = restart_q ? t_burst_q : (t_sum[T_W] ? '1 : t_sum[T_W-1:0]);

  // Coarse phase between the PSS and the DMRS of symbol 1
  logic        [    SEQ_W-1:0] coarse_offset;
  logic        [      SEQ_W:0] coarse_index;
  logic        [    SEQ_W-1:0] coarse_pss_idx;
  sss_z_t                      v_burst_q;
  logic        [SSB_HYP_W-1:0] i_prev_q;
  logic                        restart_v;
  logic                        freq_proc_done;
  logic signed [         15:0] freq_proc_frac;

  assign coarse_in_range = (dmrs_k >= SC_W'(SEQ_FIRST_SC))
      && (dmrs_k < SC_W'(SEQ_FIRST_SC + SEQ_LEN));
  assign coarse_offset = SEQ_W'(dmrs_k - SC_W'(SEQ_FIRST_SC));
  assign coarse_index = (SEQ_W + 1)'(coarse_offset) + (SEQ_W + 1)'(43 * 32'(n_id2_q));
  assign coarse_pss_idx = (coarse_index >= (SEQ_W + 1)'(SEQ_LEN))
      ? SEQ_W'(coarse_index - (SEQ_W + 1)'(SEQ_LEN)) : SEQ_W'(coarse_index);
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
            read_sym_q   <= SYM_W'(SSB_FIRST_SYM);
            read_sc_q    <= base_sc + SC_W'(SEQ_FIRST_SC) + SC_W'(seq_m_q);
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
            read_sym_q   <= SYM_W'(SSB_FIRST_SYM + 2);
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
            read_sym_q   <= dmrs_sym;
            read_sc_q    <= base_sc + dmrs_k;
          end else if (dmrs_srch_rd_ready) begin
            read_valid_q <= 1'b0;
            state_q      <= B_WAIT;
          end
        end

        B_WAIT: begin
          if (dmrs_srch_rd_valid) begin
            state_q <= B_ACCUMULATE;
          end
        end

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
            read_sym_q   <= SYM_W'(SSB_FIRST_SYM);
            read_sc_q    <= base_sc + dmrs_k;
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
            read_sym_q   <= SYM_W'(SSB_FIRST_SYM + 1);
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
        end

        default: state_q <= P_IDLE;
      endcase
    end
  end

  assign proc_seq_busy    = (state_q != P_IDLE);
  assign proc_seq_waiting = (state_q == P_WAIT);

  // Take the burst
  always_ff @(posedge clk) begin
    if ((state_q == P_IDLE) && seq_proc_start) begin
      slot_q  <= seq_proc_slot;
      first_q <= seq_proc_first;
      n_id2_q <= seq_proc_n_id2;
    end
  end

  // Walk the SSS subcarriers and lanes
  always_ff @(posedge clk) begin
    if ((state_q == P_WAIT) || (state_q == S_UPDATE)) begin
      pass_q    <= pass_next;
      seq_m_q   <= '0;
      lane_q    <= '0;
      pss_idx_q <= SEQ_W'(43 * 32'(n_id2_q));
      for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
        idx0_q[lane]   <= lane_m0[lane];
        idx1_q[lane]   <= lane_m1[lane];
        lane_x_q[lane] <= '0;
      end
      if (state_q == S_UPDATE) begin
        if (lane_q != SSS_LANE_W'(SSS_LANES - 1)) begin
          pass_q <= pass_q;
          lane_q <= lane_q + 1'b1;
          for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
            idx0_q[lane]   <= idx0_q[lane];
            idx1_q[lane]   <= idx1_q[lane];
            lane_x_q[lane] <= lane_x_q[lane];
          end
        end
      end
    end
    if ((state_q == S_WAIT_PSS) && dmrs_srch_rd_valid) begin
      pss_re_q   <= dmrs_srch_rd_data;
      pss_sign_q <= PSS_X[pss_idx_q];
    end
    if ((state_q == C_WAIT_PSS) && dmrs_srch_rd_valid) begin
      pss_re_q   <= dmrs_srch_rd_data;
      pss_sign_q <= PSS_X[coarse_pss_idx];
    end
    if (((state_q == S_WAIT_SSS) || (state_q == B_WAIT) || (state_q == C_WAIT_DMRS))
        && dmrs_srch_rd_valid) begin
      sss_re_q <= dmrs_srch_rd_data;
    end
    if (state_q == S_ACCUMULATE) begin
      seq_m_q   <= seq_m_q + 1'b1;
      pss_idx_q <= seq_next(pss_idx_q);
      for (int unsigned lane = 0; lane < SSS_LANES; lane++) begin
        idx0_q[lane] <= seq_next(idx0_q[lane]);
        idx1_q[lane] <= seq_next(idx1_q[lane]);
        if (lane_sign[lane]) begin
          lane_x_q[lane].re <= lane_x_q[lane].re - X_W'(g_re_q);
          lane_x_q[lane].im <= lane_x_q[lane].im - X_W'(g_im_q);
        end else begin
          lane_x_q[lane].re <= lane_x_q[lane].re + X_W'(g_re_q);
          lane_x_q[lane].im <= lane_x_q[lane].im + X_W'(g_im_q);
        end
      end
    end
  end

  // Form G, the SSS RE times the conjugate PSS channel, summed over antennas
  always_ff @(posedge clk) begin
    if ((state_q == S_PRODUCT) || (state_q == C_PRODUCT)) begin
      for (int unsigned a = 0; a < N_ANT; a++) begin
        g_prod_q[a][0] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].re) * (2 * SAMPLE_W + 1)'(pss_re_q[a].re);
        g_prod_q[a][1] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].im) * (2 * SAMPLE_W + 1)'(pss_re_q[a].im);
        g_prod_q[a][2] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].im) * (2 * SAMPLE_W + 1)'(pss_re_q[a].re);
        g_prod_q[a][3] <= (2 * SAMPLE_W + 1)'(sss_re_q[a].re) * (2 * SAMPLE_W + 1)'(pss_re_q[a].im);
      end
    end
    if ((state_q == S_SUM) || (state_q == C_SUM)) begin
      g_sum_re_q <= G_SUM_W'(g_prod_q[0][0]) + G_SUM_W'(g_prod_q[0][1])
          + G_SUM_W'(g_prod_q[1][0]) + G_SUM_W'(g_prod_q[1][1])
          + G_SUM_W'(g_prod_q[2][0]) + G_SUM_W'(g_prod_q[2][1])
          + G_SUM_W'(g_prod_q[3][0]) + G_SUM_W'(g_prod_q[3][1]);
      g_sum_im_q <= G_SUM_W'(g_prod_q[0][2]) - G_SUM_W'(g_prod_q[0][3])
          + G_SUM_W'(g_prod_q[1][2]) - G_SUM_W'(g_prod_q[1][3])
          + G_SUM_W'(g_prod_q[2][2]) - G_SUM_W'(g_prod_q[2][3])
          + G_SUM_W'(g_prod_q[3][2]) - G_SUM_W'(g_prod_q[3][3]);
    end
    if ((state_q == S_ROUND) || (state_q == C_ROUND)) begin
      // The channel is H = Y d with d = 1 - 2x, so x = 1 negates the sum before rounding.
      if (pss_sign_q) begin
        g_re_q <= g_round(-g_sum_re_q);
        g_im_q <= g_round(-g_sum_im_q);
      end else begin
        g_re_q <= g_round(g_sum_re_q);
        g_im_q <= g_round(g_sum_im_q);
      end
    end
  end

  // Square a lane, round, and keep the running best
  always_ff @(posedge clk) begin
    if (state_q == S_SELECT) begin
      lane_sel_q <= lane_x_q[lane_q];
    end
    // Square in two stages: x = 2^13 h + l with l unsigned gives
    // x^2 = 2^26 h^2 + 2^14 h l + l^2
    if (state_q == S_SQUARE) begin
      sq_high_re_q <= (X_W + 1)'($signed(
          lane_sel_q.re[X_W-1:13]
      ) * $signed(
          lane_sel_q.re[X_W-1:13]
      ));
      sq_high_im_q <= (X_W + 1)'($signed(
          lane_sel_q.im[X_W-1:13]
      ) * $signed(
          lane_sel_q.im[X_W-1:13]
      ));
      sq_cross_q.re <= X_W'($signed(
          lane_sel_q.re[X_W-1:13]
      ) * $signed(
          {1'b0, lane_sel_q.re[12:0]}
      ));
      sq_cross_q.im <= X_W'($signed(
          lane_sel_q.im[X_W-1:13]
      ) * $signed(
          {1'b0, lane_sel_q.im[12:0]}
      ));
      sq_low_q.re <= $signed(X_W'(lane_sel_q.re[12:0] * lane_sel_q.re[12:0]));
      sq_low_q.im <= $signed(X_W'(lane_sel_q.im[12:0] * lane_sel_q.im[12:0]));
    end
    if (state_q == S_SQUARE_SUM) begin
      sq_re_q <= $unsigned(
          ((2 * X_W)'(sq_high_re_q) <<< 26) + ((2 * X_W)'(sq_cross_q.re) <<< 14)
          + (2 * X_W)'(sq_low_q.re)
      );
      sq_im_q <= $unsigned(
          ((2 * X_W)'(sq_high_im_q) <<< 26) + ((2 * X_W)'(sq_cross_q.im) <<< 14)
          + (2 * X_W)'(sq_low_q.im)
      );
    end
    if (state_q == S_FETCH) begin
      s_burst_q <= S_W'(((2 * X_W + 1)'(sq_re_q) + (2 * X_W + 1)'(sq_im_q)
          + (2 * X_W + 1)'(32'd1 << (S_SHIFT - 1))) >> S_SHIFT);
    end
    if ((state_q == S_UPDATE) && (!best_set_q || (s_new > best_s_q))) begin
      best_s_q <= s_new;
      best_n_q <= lane_id;
      best_x_q <= lane_x_q[lane_q];
    end
  end

  // Walk the PBCH DMRS hypotheses and REs
  always_ff @(posedge clk) begin
    if (state_q == S_UPDATE) begin
      n_id_q <= 10'(3 * 32'(best_n_q) + 32'(n_id2_q));
      hyp_q  <= '0;
      if (!best_set_q || (s_new > best_s_q)) begin
        n_id_q <= 10'(3 * 32'(lane_id) + 32'(n_id2_q));
      end
    end
    if ((state_q == B_START) || (state_q == C_START)) begin
      skip_q        <= '0;
      dmrs_m_q      <= '0;
      block_count_q <= '0;
      t_burst_q     <= '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        w_q[a] <= '0;
      end
    end
    if ((state_q == B_SKIP) || (state_q == C_SKIP)) begin
      skip_q <= skip_q + 1'b1;
    end
    if ((state_q == C_ACCUMULATE) || ((state_q == C_NEXT) && !coarse_in_range)) begin
      dmrs_m_q <= dmrs_m_q + 1'b1;
    end
    if (state_q == B_ACCUMULATE) begin
      dmrs_m_q      <= dmrs_m_q + 1'b1;
      block_count_q <= (block_count_q == 3'(DMRS_BLOCK - 1)) ? '0 : block_count_q + 1'b1;
      block_step_q  <= '0;
      for (int unsigned a = 0; a < N_ANT; a++) begin
        // Y conj(rho), rho = (1 - 2c0) + j (1 - 2c1)
        w_q[a].re <= w_q[a].re + (gold_bits[0] ? -W_W'(sss_re_q[a].re) : W_W'(sss_re_q[a].re))
            + (gold_bits[1] ? -W_W'(sss_re_q[a].im) : W_W'(sss_re_q[a].im));
        w_q[a].im <= w_q[a].im + (gold_bits[0] ? -W_W'(sss_re_q[a].im) : W_W'(sss_re_q[a].im))
            - (gold_bits[1] ? -W_W'(sss_re_q[a].re) : W_W'(sss_re_q[a].re));
      end
    end
    if (state_q == B_BLOCK) begin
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
    if (state_q == B_HYP_END) begin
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
    if (state_q == C_START) begin
      v_burst_q <= '0;
    end
    if (state_q == C_ACCUMULATE) begin
      v_burst_q.re <= v_burst_q.re + (gold_bits[0] ? -Z_W'(g_re_q) : Z_W'(g_re_q))
          + (gold_bits[1] ? -Z_W'(g_im_q) : Z_W'(g_im_q));
      v_burst_q.im <= v_burst_q.im + (gold_bits[0] ? -Z_W'(g_im_q) : Z_W'(g_im_q))
          - (gold_bits[1] ? -Z_W'(g_re_q) : Z_W'(g_re_q));
    end
  end

endmodule
