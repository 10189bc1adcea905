// PSS exclusion windows

module pxo_pss_mask
  import pxo_pkg::*;
  import pxo_pss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic             pss_clear,
    input vec_idx_t         top_mask_start,
    input logic       [2:0] top_mask_decim_log2,
    input srch_excl_t       srch_pss_excl,

    input logic        comb_det_valid,
    // Only the sample index and the order of the metrics are used here.
    /* verilator lint_off UNUSEDSIGNAL */
    input pss_metric_t comb_det_metric,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [PSS_SEQS-1:0] mask_det_excl
);

  // Take the sample index with its first metric. The flags are ready five cycles later, long
  // before the last metric of the same sample, which the detector waits for.
  logic metric_first;

  assign metric_first = comb_det_valid && (comb_det_metric.n_id2 == 2'd0)
      && (comb_det_metric.cfo_hyp == -3'sd2);

  // Step back to the first useful sample of the PSS
  logic        x0_valid_q;
  logic [31:0] x0_back_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x0_valid_q <= 1'b0;
    end else begin
      x0_valid_q <= metric_first && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (metric_first) begin
      x0_back_q <= comb_det_metric.j - PSS_PEAK_BACK;
    end
  end

  // Vector index v of that sample
  logic     x1_valid_q;
  vec_idx_t x1_at_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x1_valid_q <= 1'b0;
    end else begin
      x1_valid_q <= x0_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (x0_valid_q) begin
      x1_at_q <= top_mask_start + (x0_back_q << top_mask_decim_log2);
    end
  end

  // Take the window starts at the edge that ends x1. The subtraction is a stage later, so that
  // the port feeds only flops and every field is still sampled in the cycle it always was.
  logic     x2_valid_q;
  vec_idx_t x2_at_q;
  vec_idx_t x2_start_q [SRCH_EXCL_N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x2_valid_q <= 1'b0;
    end else begin
      x2_valid_q <= x1_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (x1_valid_q) begin
      x2_at_q <= x1_at_q;
      for (int unsigned e = 0; e < SRCH_EXCL_N; e++) begin
        x2_start_q[e] <= srch_pss_excl[e].start;
      end
    end
  end

  // Distance from each window start, with the entry's sequences
  logic                                     x3_valid_q;
  vec_idx_t                                 x3_offset_q[SRCH_EXCL_N];
  logic     [SRCH_EXCL_N-1:0][PSS_SEQS-1:0] x3_seqs_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      x3_valid_q <= 1'b0;
    end else begin
      x3_valid_q <= x2_valid_q && !pss_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (x2_valid_q) begin
      for (int unsigned e = 0; e < SRCH_EXCL_N; e++) begin
        x3_offset_q[e] <= x2_at_q - x2_start_q[e];
        for (int unsigned u = 0; u < PSS_SEQS; u++) begin
          x3_seqs_q[e][u] <= srch_pss_excl[e].valid && (srch_pss_excl[e].n_id2 == 2'(u));
        end
      end
    end
  end

  // Compare with the window length 16D and collect the sequences
  localparam int unsigned EXCL_SPAN_LOG2 = 4;

  vec_idx_t                span;
  logic     [PSS_SEQS-1:0] hit;

  assign span = vec_idx_t'(1) << (4'(top_mask_decim_log2) + 4'(EXCL_SPAN_LOG2));

  always_comb begin
    hit = '0;
    for (int unsigned e = 0; e < SRCH_EXCL_N; e++) begin
      if (x3_offset_q[e] <= span) begin
        hit = hit | x3_seqs_q[e];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_det_excl <= '0;
    end else if (pss_clear) begin
      mask_det_excl <= '0;
    end else if (x3_valid_q) begin
      mask_det_excl <= hit;
    end
  end

endmodule
