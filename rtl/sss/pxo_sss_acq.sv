// Strongest detection of an acquisition window

module pxo_sss_acq
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     seq_acq_clear,
    input vec_idx_t seq_acq_period,

    input logic     seq_acq_det_valid,
    input pss_det_t seq_acq_det,

    output logic     acq_seq_busy,
    output logic     acq_seq_best_valid,
    output pss_det_t acq_seq_best,
    output vec_idx_t acq_seq_next_at,
    output vec_idx_t acq_seq_after_at
);

  localparam int unsigned TERM_W = PSS_METRIC_W + 1;
  localparam int unsigned SUM_W = PSS_METRIC_W + 2;
  localparam int unsigned COUNT_W = $clog2(PSS_LEVEL_W + 1);

  // The candidate replaces the best when M_c W_b > M_b W_c, found from the sign of
  // M_c W_b - M_b W_c. The difference is summed over one level bit per cycle from the lowest,
  // so each cycle holds one subtraction and one addition. Detections come at least 127
  // decimated samples apart, far more than the 45 cycles this takes.
  typedef enum logic [1:0] {
    CMP_IDLE,
    CMP_RUN,
    CMP_DECIDE
  } cmp_e;

  cmp_e                          cmp_q;
  pss_det_t                      cand_q;
  logic        [PSS_LEVEL_W-1:0] best_bits_q;
  logic        [PSS_LEVEL_W-1:0] cand_bits_q;
  logic        [    COUNT_W-1:0] term_count_q;
  logic                          term_valid_q;
  logic        [    COUNT_W-1:0] sum_count_q;
  logic signed [     TERM_W-1:0] term_q;
  logic signed [     TERM_W-1:0] acc_q;
  logic                          sticky_q;
  logic signed [      SUM_W-1:0] sum;
  logic        [     TERM_W-1:0] term_plus;
  logic        [     TERM_W-1:0] term_minus;
  logic                          take_first;
  logic                          take_cmp;
  logic                          replace;

  assign take_first = seq_acq_det_valid && !acq_seq_best_valid && (cmp_q == CMP_IDLE);
  assign take_cmp   = seq_acq_det_valid && acq_seq_best_valid && (cmp_q == CMP_IDLE);
  assign term_plus  = best_bits_q[0] ? TERM_W'(cand_q.metric) : '0;
  assign term_minus = cand_bits_q[0] ? TERM_W'(acq_seq_best.metric) : '0;
  assign sum        = SUM_W'(acc_q) + SUM_W'(term_q);
  assign replace    = !acc_q[TERM_W-1] && ((acc_q != '0) || sticky_q);

  // Run the compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmp_q        <= CMP_IDLE;
      cand_q       <= '0;
      best_bits_q  <= '0;
      cand_bits_q  <= '0;
      term_count_q <= '0;
      term_valid_q <= 1'b0;
      sum_count_q  <= '0;
      term_q       <= '0;
      acc_q        <= '0;
      sticky_q     <= 1'b0;
    end else if (seq_acq_clear) begin
      cmp_q        <= CMP_IDLE;
      term_valid_q <= 1'b0;
    end else begin
      case (cmp_q)
        CMP_IDLE: begin
          if (take_cmp) begin
            cmp_q        <= CMP_RUN;
            cand_q       <= seq_acq_det;
            best_bits_q  <= acq_seq_best.level;
            cand_bits_q  <= seq_acq_det.level;
            term_count_q <= '0;
            term_valid_q <= 1'b0;
            sum_count_q  <= '0;
            acc_q        <= '0;
            sticky_q     <= 1'b0;
          end
        end
        CMP_RUN: begin
          // Form the term of one level bit
          if (term_count_q != COUNT_W'(PSS_LEVEL_W)) begin
            term_q       <= $signed(term_plus - term_minus);
            term_valid_q <= 1'b1;
            term_count_q <= term_count_q + 1'b1;
            best_bits_q  <= best_bits_q >> 1;
            cand_bits_q  <= cand_bits_q >> 1;
          end else begin
            term_valid_q <= 1'b0;
          end

          // Add it and keep the bit shifted out
          if (term_valid_q) begin
            acc_q       <= TERM_W'(sum >>> 1);
            sticky_q    <= sticky_q || sum[0];
            sum_count_q <= sum_count_q + 1'b1;
            if (sum_count_q == COUNT_W'(PSS_LEVEL_W - 1)) begin
              cmp_q <= CMP_DECIDE;
            end
          end
        end
        CMP_DECIDE: begin
          cmp_q <= CMP_IDLE;
        end
        default: begin
          cmp_q <= CMP_IDLE;
        end
      endcase
    end
  end

  // Keep the best detection and its next two images
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_seq_best_valid <= 1'b0;
      acq_seq_best       <= '0;
      acq_seq_next_at    <= '0;
      acq_seq_after_at   <= '0;
    end else if (seq_acq_clear) begin
      acq_seq_best_valid <= 1'b0;
    end else begin
      if (take_first) begin
        acq_seq_best_valid <= 1'b1;
        acq_seq_best       <= seq_acq_det;
        acq_seq_next_at    <= seq_acq_det.pss_at + seq_acq_period;
        acq_seq_after_at   <= seq_acq_det.pss_at + (seq_acq_period << 1);
      end
      if ((cmp_q == CMP_DECIDE) && replace) begin
        acq_seq_best     <= cand_q;
        acq_seq_next_at  <= cand_q.pss_at + seq_acq_period;
        acq_seq_after_at <= cand_q.pss_at + (seq_acq_period << 1);
      end
    end
  end

  assign acq_seq_busy = (cmp_q != CMP_IDLE);

endmodule
