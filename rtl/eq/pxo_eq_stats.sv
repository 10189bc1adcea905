// Equalizer slot statistics

module pxo_eq_stats
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // Events from the join
    input logic                                    join_stats_re,
    input logic                                    join_stats_end,
    input inflight_idx_t                           join_stats_idx,
    input qam_e                                    join_stats_qam,
    input logic          [        2:0]             join_stats_layers,
    input logic          [  SAT_W-1:0]             join_stats_fft_sat,
    input logic          [N_LAYER-1:0][SINR_W-1:0] join_stats_sinr,

    // Last beat of a slot accepted by the sink
    input logic out_stats_closed,

    // Statistics to the control unit
    output logic           eq_ctl_stats_valid,
    input  logic           ctl_eq_stats_ready,
    output eq_slot_stats_t eq_ctl_stats,
    output logic           stats_walk_accept
);

  localparam int unsigned STATS_W = $bits(eq_slot_stats_t);
  localparam int unsigned STATS_DEPTH = INFLIGHT_DEPTH;
  localparam int unsigned STATS_CNT_W = INFLIGHT_W + 1;

  logic [31:0] llr_count_q;
  logic [15:0] re_count_q;
  logic [N_LAYER-1:0][SUM_W-1:0] sinr_sum_q;
  logic [N_LAYER-1:0][SUM_W-1:0] sinr_next;
  logic [STATS_CNT_W-1:0] closed_q;
  logic stats_in_ready;
  logic stats_valid;
  logic stats_full;
  logic stats_empty;
  logic [STATS_CNT_W-1:0] stats_count;
  logic unused_stats_flags;
  logic [STATS_W-1:0] stats_head;
  logic accept;
  logic [5:0] llr_per_re;
  eq_slot_stats_t stats_d;

  // Add the layer SINRs. A slot has at most 45,864 data REs, so the sums stay below 2^32.
  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      if (3'(v) < join_stats_layers) begin
        sinr_next[v] = sinr_sum_q[v] + SUM_W'(join_stats_sinr[v]);
      end else begin
        sinr_next[v] = sinr_sum_q[v];
      end
    end
  end

  assign llr_per_re = 6'(eq_qm(join_stats_qam)) * 6'(join_stats_layers);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      llr_count_q <= '0;
      re_count_q  <= '0;
      sinr_sum_q  <= '0;
    end else if (ctl_dp_clear || join_stats_end) begin
      llr_count_q <= '0;
      re_count_q  <= '0;
      sinr_sum_q  <= '0;
    end else if (join_stats_re) begin
      llr_count_q <= llr_count_q + 32'(llr_per_re);
      re_count_q  <= re_count_q + 1'b1;
      sinr_sum_q  <= sinr_next;
    end
  end

  // Queue the totals at the slot end
  always_comb begin
    stats_d.idx = join_stats_idx;
    stats_d.aborted = 1'b0;
    stats_d.llr_count = llr_count_q;
    stats_d.re_count = re_count_q;
    stats_d.fft_sat_count = join_stats_fft_sat;
    stats_d.sinr_sum = sinr_sum_q;
  end

  pxo_fifo #(
      .DEPTH(STATS_DEPTH),
      .WIDTH(STATS_W)
  ) u_stats_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (join_stats_end),
      .in_ready (stats_in_ready),
      .in_data  (stats_d),
      .out_valid(stats_valid),
      .out_ready(accept),
      .out_data (stats_head),
      .full     (stats_full),
      .empty    (stats_empty),
      .count    (stats_count)
  );

  // The walk opens at most one slot per in-flight entry, so only the checker reads ready and the
  // flags
  assign unused_stats_flags = ^{stats_in_ready, stats_full, stats_empty, stats_count};

  // Offer a slot's statistics once its last beat is taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed_q <= '0;
    end else if (ctl_dp_clear) begin
      closed_q <= '0;
    end else if (out_stats_closed != accept) begin
      closed_q <= out_stats_closed ? closed_q + 1'b1 : closed_q - 1'b1;
    end
  end

  assign eq_ctl_stats_valid = (closed_q != '0) && stats_valid;
  assign eq_ctl_stats = eq_slot_stats_t'(stats_head);
  assign accept = eq_ctl_stats_valid && ctl_eq_stats_ready;
  assign stats_walk_accept = accept;

endmodule
