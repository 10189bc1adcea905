// Equalizer read-data join

module pxo_eq_join
  import pxo_pkg::*;
  import pxo_eq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic ctl_dp_clear,

    // Tokens from the issue stage
    input  logic    issue_join_tok_valid,
    input  eq_tok_t issue_join_tok,
    output logic    join_issue_tok_pop,

    // Read data
    input logic    reb_eq_rd_valid,
    input re_vec_t reb_eq_rd_data,
    input logic    mmse_eq_rd_valid,
    input wset_t   mmse_eq_rd_wset,

    // Statistics events
    output logic                                    join_stats_re,
    output logic                                    join_stats_end,
    output inflight_idx_t                           join_stats_idx,
    output qam_e                                    join_stats_qam,
    output logic          [        2:0]             join_stats_layers,
    output logic          [  SAT_W-1:0]             join_stats_fft_sat,
    output logic          [N_LAYER-1:0][SINR_W-1:0] join_stats_sinr,

    // Half-RE items
    output logic     join_mac_valid_s1,
    output eq_item_t join_mac_item_s1
);

  localparam int unsigned TOK_W = $bits(eq_tok_t);
  localparam int unsigned Y_W = $bits(re_vec_t);
  localparam int unsigned WSET_W = $bits(wset_t);

  logic tok_in_ready;
  logic y_in_ready;
  logic w_in_ready;
  logic tok_valid;
  logic y_valid;
  logic w_valid;
  logic [2:0] fifo_full;
  logic [2:0] fifo_empty;
  logic [2:0][DATA_CNT_W-1:0] fifo_count;
  logic unused_fifo_flags;
  logic [TOK_W-1:0] tok_head_bits;
  logic [Y_W-1:0] y_head_bits;
  logic [WSET_W-1:0] w_head_bits;
  eq_tok_t tok_head;
  wset_t w_head;
  logic pop;
  logic data_pop;
  logic hold_free;

  // RE held for its two items
  logic hold_valid_q;
  logic hold_phase_q;
  logic hold_end_q;
  logic [7:0] hold_tag_q;
  qam_e hold_qam_q;
  logic [2:0] hold_layers_q;
  logic [SCALE_W-1:0] hold_mult_q;
  exp_t hold_exp_q;
  kc_t hold_kc_q;
  logic [PHASE_W-1:0] hold_step_q;
  re_vec_t hold_y_q;
  wset_t hold_w_q;

  eq_item_t item_d;

  pxo_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(TOK_W)
  ) u_tok_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (issue_join_tok_valid),
      .in_ready (tok_in_ready),
      .in_data  (TOK_W'(issue_join_tok)),
      .out_valid(tok_valid),
      .out_ready(pop),
      .out_data (tok_head_bits),
      .full     (fifo_full[0]),
      .empty    (fifo_empty[0]),
      .count    (fifo_count[0])
  );

  pxo_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(Y_W)
  ) u_y_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (reb_eq_rd_valid),
      .in_ready (y_in_ready),
      .in_data  (Y_W'(reb_eq_rd_data)),
      .out_valid(y_valid),
      .out_ready(data_pop),
      .out_data (y_head_bits),
      .full     (fifo_full[1]),
      .empty    (fifo_empty[1]),
      .count    (fifo_count[1])
  );

  pxo_fifo #(
      .DEPTH(DATA_DEPTH),
      .WIDTH(WSET_W)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (ctl_dp_clear),
      .in_valid (mmse_eq_rd_valid),
      .in_ready (w_in_ready),
      .in_data  (WSET_W'(mmse_eq_rd_wset)),
      .out_valid(w_valid),
      .out_ready(data_pop),
      .out_data (w_head_bits),
      .full     (fifo_full[2]),
      .empty    (fifo_empty[2]),
      .count    (fifo_count[2])
  );

  // The token credit bounds all three FIFOs, so only the checker reads their ready and flags
  assign unused_fifo_flags = ^{tok_in_ready, y_in_ready, w_in_ready, fifo_full, fifo_empty,
                               fifo_count};

  assign tok_head = eq_tok_t'(tok_head_bits);

  // Pop a token with its data once the held RE has issued both items
  assign hold_free = !hold_valid_q || hold_phase_q || hold_end_q;
  assign pop = hold_free && tok_valid && (tok_head.slot_end || (y_valid && w_valid));
  assign data_pop = pop && !tok_head.slot_end;
  assign join_issue_tok_pop = pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
      hold_phase_q <= 1'b0;
    end else if (ctl_dp_clear) begin
      hold_valid_q <= 1'b0;
      hold_phase_q <= 1'b0;
    end else if (pop) begin
      hold_valid_q <= 1'b1;
      hold_phase_q <= 1'b0;
    end else if (hold_free) begin
      hold_valid_q <= 1'b0;
      hold_phase_q <= 1'b0;
    end else begin
      hold_phase_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      hold_end_q <= tok_head.slot_end;
      hold_tag_q <= tok_head.ctx.tag;
      hold_qam_q <= tok_head.ctx.qam;
      hold_layers_q <= tok_head.ctx.layers;
      hold_mult_q <= tok_head.ctx.llr_mult;
      hold_exp_q <= tok_head.sym_exp;
      hold_kc_q <= tok_head.kc;
      hold_step_q <= tok_head.step;
      hold_y_q <= re_vec_t'(y_head_bits);
      hold_w_q <= w_head;
    end
  end

  // Statistics events at the pop
  assign join_stats_re = pop && !tok_head.slot_end;
  assign join_stats_end = pop && tok_head.slot_end;
  assign join_stats_idx = tok_head.ctx.idx;
  assign join_stats_qam = tok_head.ctx.qam;
  assign join_stats_layers = tok_head.ctx.layers;
  assign join_stats_fft_sat = tok_head.fft_sat;
  assign w_head = wset_t'(w_head_bits);
  assign join_stats_sinr = w_head.sinr;

  // Split the held RE into two items of two layers
  always_comb begin
    item_d = '0;
    item_d.side.zside.lside.slot_end = hold_end_q;
    item_d.side.zside.lside.hi = hold_phase_q;
    item_d.side.zside.lside.tag = hold_tag_q;
    item_d.side.zside.lside.qam = hold_qam_q;
    item_d.side.zside.lside.layers = hold_layers_q;
    item_d.side.zside.llr_mult = hold_mult_q;
    item_d.side.exp_total = ETOT_W'(hold_w_q.w_exp) + ETOT_W'(hold_exp_q) +
        $signed(ETOT_W'(Z_EXP_OFFSET));
    item_d.side.kc = hold_kc_q;
    item_d.side.step = hold_step_q;
    item_d.y = hold_y_q;
    for (int unsigned l = 0; l < ITEM_LAYERS; l++) begin
      item_d.side.zside.sinr[l] = hold_w_q.sinr[2*32'(hold_phase_q)+l];
      item_d.w[l] = hold_w_q.w[2*32'(hold_phase_q)+l];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      join_mac_valid_s1 <= 1'b0;
    end else if (ctl_dp_clear) begin
      join_mac_valid_s1 <= 1'b0;
    end else begin
      join_mac_valid_s1 <= hold_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_valid_q) begin
      join_mac_item_s1 <= item_d;
    end
  end

endmodule
