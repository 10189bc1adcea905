// Solve lane, eight columns per set

module pxo_mmse_lane
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic     in_valid,
    input lane_op_t in_op,

    output logic    out_valid,
    output solved_t out_solved
);

  localparam int unsigned N_SLOT = 3;
  localparam int unsigned SLOT_W = 2;
  localparam int unsigned COL_W = 3;
  localparam int unsigned TAG_W = SLOT_W + COL_W;
  localparam int unsigned PRE_W = X_W + 1;
  localparam int unsigned DP_W = X_W + R_W + 1;
  localparam logic signed [PRE_W-1:0] PRE_ONE = PRE_W'(1);
  localparam logic signed [DP_W-1:0] DP_ONE = DP_W'(1);
  localparam int unsigned SPLIT = X_W / 2;
  localparam int unsigned DLOW_W = SPLIT + R_W + 2;
  localparam int unsigned DHIGH_W = X_W - SPLIT + R_W + 1;
  localparam int unsigned DSHIFT_W = 7;
  localparam logic signed [X_W-1:0] UNIT_X = signed'(UNIT);
  localparam logic signed [X_W-1:0] ZERO_X = '0;

  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic [COL_W-1:0]  col;
  } tag_t;

  typedef struct packed {
    logic signed [DP_W-1:0] im;
    logic signed [DP_W-1:0] re;
  } diag_t;

  typedef struct packed {
    logic signed [PRE_W-1:0] im;
    logic signed [PRE_W-1:0] re;
  } pre_t;

  typedef struct packed {
    logic signed [DLOW_W-1:0]  low;
    logic signed [DHIGH_W-1:0] high;
  } diag_partial_t;

  typedef struct packed {
    diag_partial_t im;
    diag_partial_t re;
  } diag_split_t;

  typedef struct packed {
    logic signed [SPLIT:0]       low;
    logic signed [X_W-SPLIT-1:0] high;
  } operand_t;

  typedef struct packed {
    operand_t im;
    operand_t re;
  } diag_operand_t;

  lane_op_t bank_q[N_SLOT];
  logic [SLOT_W-1:0] write_slot_q;

  logic issue_q;
  tag_t issue_tag_q;

  logic [1:0] feed_valid_q;
  tag_t feed_tag_q[2];
  logic feed_unit_q;
  pre_t [N_LAYER-1:0] feed_pre_q;
  xvec_t feed_x_q;

  logic [N_LAYER-1:0] forward_valid;
  logic [N_LAYER-1:0] forward_valid_next;
  tag_t forward_tag[N_LAYER];
  tag_t forward_tag_next[N_LAYER];
  xvec_t forward_x[N_LAYER];
  cplx_l_t [N_LAYER-2:0][N_LAYER-1:0] forward_coef;

  logic [2:0] diag_valid_q;
  tag_t diag_tag_q[3];
  diag_split_t [N_LAYER-1:0] diag_product_q;
  logic [N_LAYER-1:0][DSHIFT_W-1:0] diag_shift_q;
  logic [N_LAYER-1:0][R_W-1:0] diag_r_q;
  diag_t [N_LAYER-1:0] diag_pre_q;
  diag_t [N_LAYER-1:0] diag_round;
  xvec_t diag_x_q;

  logic [N_LAYER-1:0] backward_valid;
  logic [N_LAYER-1:0] backward_valid_next;
  tag_t backward_tag[N_LAYER];
  tag_t backward_tag_next[N_LAYER];
  xvec_t backward_x[N_LAYER];
  cplx_l_t [N_LAYER-1:1][N_LAYER-1:0] backward_coef;

  logic gather_valid_q;
  solved_t gather_q;

  cplx16_t [N_LAYER-1:0][N_ANT-1:0] feed_h;
  shift_t feed_b_shift;
  logic [N_LAYER-1:0][K_W-1:0] diag_k;
  logic [K_W-1:0] diag_k_min;
  logic signed [R_W:0] diag_r[N_LAYER];
  diag_t [N_LAYER-1:0] diag_join;
  diag_operand_t [N_LAYER-1:0] diag_operand;
  pre_t [N_LAYER-1:0] column_value;

  // Store the operands of a dispatched set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_slot_q <= '0;
    end else if (clear) begin
      write_slot_q <= '0;
    end else if (in_valid) begin
      write_slot_q <= (write_slot_q == SLOT_W'(N_SLOT - 1)) ? '0 : write_slot_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      bank_q[write_slot_q] <= in_op;
    end
  end

  // Issue the eight columns on consecutive cycles
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      issue_tag_q <= '0;
    end else if (clear) begin
      issue_q <= 1'b0;
      issue_tag_q <= '0;
    end else if (in_valid) begin
      issue_q <= 1'b1;
      issue_tag_q <= '{slot: write_slot_q, col: '0};
    end else if (issue_q) begin
      issue_q <= (issue_tag_q.col != COL_W'(N_COLUMN - 1));
      issue_tag_q.col <= issue_tag_q.col + 1'b1;
    end
  end

  // Shift the conjugated channel of one antenna, or mark a unit column
  assign feed_h = bank_q[issue_tag_q.slot].side.h;
  assign feed_b_shift = bank_q[issue_tag_q.slot].side.b_shift;

  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      column_value[v].re = PRE_W'(feed_h[v][issue_tag_q.col[1:0]].re);
      column_value[v].im = -PRE_W'(feed_h[v][issue_tag_q.col[1:0]].im);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_valid_q <= '0;
    end else if (clear) begin
      feed_valid_q <= '0;
    end else begin
      feed_valid_q <= {feed_valid_q[0], issue_q};
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        if (feed_b_shift > 0) begin
          feed_pre_q[v].re <= column_value[v].re >>> (feed_b_shift - shift_t'(1));
          feed_pre_q[v].im <= column_value[v].im >>> (feed_b_shift - shift_t'(1));
        end else begin
          feed_pre_q[v].re <= column_value[v].re <<< (-feed_b_shift);
          feed_pre_q[v].im <= column_value[v].im <<< (-feed_b_shift);
        end
      end
      feed_unit_q   <= issue_tag_q.col[2];
      feed_tag_q[0] <= issue_tag_q;
    end
  end

  // Round the right-hand column
  always_ff @(posedge clk) begin
    if (feed_valid_q[0]) begin
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        if (feed_unit_q) begin
          feed_x_q[v].re <= (v == 32'(feed_tag_q[0].col[1:0])) ? UNIT_X : ZERO_X;
          feed_x_q[v].im <= '0;
        end else if (bank_q[feed_tag_q[0].slot].side.b_shift > 0) begin
          feed_x_q[v].re <= X_W'((feed_pre_q[v].re + PRE_ONE) >>> 1);
          feed_x_q[v].im <= X_W'((feed_pre_q[v].im + PRE_ONE) >>> 1);
        end else begin
          feed_x_q[v].re <= X_W'(feed_pre_q[v].re);
          feed_x_q[v].im <= X_W'(feed_pre_q[v].im);
        end
      end
      feed_tag_q[1] <= feed_tag_q[0];
    end
  end

  // Forward substitution with L
  assign forward_valid[0] = feed_valid_q[1];
  assign forward_valid_next[0] = feed_valid_q[0];
  assign forward_tag[0] = feed_tag_q[1];
  assign forward_tag_next[0] = feed_tag_q[0];
  assign forward_x[0] = feed_x_q;

  for (genvar j = 0; j < N_LAYER - 1; j++) begin : g_forward
    always_comb begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        forward_coef[j][i] = (i > j) ? bank_q[forward_tag_next[j].slot].l[l_index(i, j)] : '0;
      end
    end

    pxo_mmse_elim #(
        .PIVOT   (j),
        .BACKWARD(1'b0),
        .TAG_W   (TAG_W)
    ) u_elim (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .in_valid      (forward_valid[j]),
        .in_valid_next (forward_valid_next[j]),
        .in_tag        (forward_tag[j]),
        .in_x          (forward_x[j]),
        .in_coef_next  (forward_coef[j]),
        .out_valid     (forward_valid[j+1]),
        .out_valid_next(forward_valid_next[j+1]),
        .out_tag       (forward_tag[j+1]),
        .out_tag_next  (forward_tag_next[j+1]),
        .out_x         (forward_x[j+1])
    );
  end

  // Scale each row by its reciprocal pivot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diag_valid_q <= '0;
    end else if (clear) begin
      diag_valid_q <= '0;
    end else begin
      diag_valid_q <= {diag_valid_q[1:0], forward_valid[N_LAYER-1]};
    end
  end

  // Take the reciprocal pivots a cycle ahead of their item
  // The bank read by tag in front of the multipliers misses the clock otherwise.
  always_ff @(posedge clk) begin
    if (forward_valid_next[N_LAYER-1]) begin
      diag_r_q <= bank_q[forward_tag_next[N_LAYER-1].slot].r;
    end
  end

  // Split each row into halves
  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      diag_r[j] = $signed({1'b0, diag_r_q[j]});
      diag_operand[j].re.low = $signed({1'b0, forward_x[N_LAYER-1][j].re[SPLIT-1:0]});
      diag_operand[j].re.high = $signed(forward_x[N_LAYER-1][j].re[X_W-1:SPLIT]);
      diag_operand[j].im.low = $signed({1'b0, forward_x[N_LAYER-1][j].im[SPLIT-1:0]});
      diag_operand[j].im.high = $signed(forward_x[N_LAYER-1][j].im[X_W-1:SPLIT]);
    end
  end

  assign diag_k = bank_q[forward_tag[N_LAYER-1].slot].k;
  assign diag_k_min = bank_q[forward_tag[N_LAYER-1].slot].k_min;

  // Multiply each half of the row by its reciprocal pivot
  always_ff @(posedge clk) begin
    if (forward_valid[N_LAYER-1]) begin
      for (int unsigned j = 0; j < N_LAYER; j++) begin
        diag_product_q[j].re.low <= DLOW_W'(diag_operand[j].re.low) * DLOW_W'(diag_r[j]);
        diag_product_q[j].re.high <= DHIGH_W'(diag_operand[j].re.high) * DHIGH_W'(diag_r[j]);
        diag_product_q[j].im.low <= DLOW_W'(diag_operand[j].im.low) * DLOW_W'(diag_r[j]);
        diag_product_q[j].im.high <= DHIGH_W'(diag_operand[j].im.high) * DHIGH_W'(diag_r[j]);
        diag_shift_q[j] <= DSHIFT_W'(diag_k[j]) + DSHIFT_W'(E_FRAC - 1) - DSHIFT_W'(diag_k_min);
      end
      diag_tag_q[0] <= forward_tag[N_LAYER-1];
    end
  end

  // Join the halves and align to the common exponent
  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      diag_join[j].re = (DP_W'(diag_product_q[j].re.high) <<< SPLIT)
          + DP_W'(diag_product_q[j].re.low);
      diag_join[j].im = (DP_W'(diag_product_q[j].im.high) <<< SPLIT)
          + DP_W'(diag_product_q[j].im.low);
    end
  end

  always_ff @(posedge clk) begin
    if (diag_valid_q[0]) begin
      for (int unsigned j = 0; j < N_LAYER; j++) begin
        diag_pre_q[j].re <= diag_join[j].re >>> diag_shift_q[j];
        diag_pre_q[j].im <= diag_join[j].im >>> diag_shift_q[j];
      end
      diag_tag_q[1] <= diag_tag_q[0];
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < N_LAYER; j++) begin
      diag_round[j].re = (diag_pre_q[j].re + DP_ONE) >>> 1;
      diag_round[j].im = (diag_pre_q[j].im + DP_ONE) >>> 1;
    end
  end

  always_ff @(posedge clk) begin
    if (diag_valid_q[1]) begin
      for (int unsigned j = 0; j < N_LAYER; j++) begin
        diag_x_q[j].re <= X_W'(pxo_sat(64'(diag_round[j].re), X_W));
        diag_x_q[j].im <= X_W'(pxo_sat(64'(diag_round[j].im), X_W));
      end
      diag_tag_q[2] <= diag_tag_q[1];
    end
  end

  // Backward substitution with L^H
  assign backward_valid[N_LAYER-1] = diag_valid_q[2];
  assign backward_valid_next[N_LAYER-1] = diag_valid_q[1];
  assign backward_tag[N_LAYER-1] = diag_tag_q[2];
  assign backward_tag_next[N_LAYER-1] = diag_tag_q[1];
  assign backward_x[N_LAYER-1] = diag_x_q;

  for (genvar j = N_LAYER - 1; j > 0; j--) begin : g_backward
    always_comb begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        backward_coef[j][i] = (i < j) ? bank_q[backward_tag_next[j].slot].l[l_index(j, i)] : '0;
      end
    end

    pxo_mmse_elim #(
        .PIVOT   (j),
        .BACKWARD(1'b1),
        .TAG_W   (TAG_W)
    ) u_elim (
        .clk           (clk),
        .rst_n         (rst_n),
        .clear         (clear),
        .in_valid      (backward_valid[j]),
        .in_valid_next (backward_valid_next[j]),
        .in_tag        (backward_tag[j]),
        .in_x          (backward_x[j]),
        .in_coef_next  (backward_coef[j]),
        .out_valid     (backward_valid[j-1]),
        .out_valid_next(backward_valid_next[j-1]),
        .out_tag       (backward_tag[j-1]),
        .out_tag_next  (backward_tag_next[j-1]),
        .out_x         (backward_x[j-1])
    );
  end

  // The last step has no step behind it to take coefficients for
  logic unused_backward_next;
  assign unused_backward_next = backward_valid_next[0];

  // Gather the weights and the diagonal of the inverse
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_q <= 1'b0;
    end else if (clear) begin
      gather_valid_q <= 1'b0;
    end else begin
      gather_valid_q <= backward_valid[0] && (backward_tag[0].col == COL_W'(N_COLUMN - 1));
    end
  end

  always_ff @(posedge clk) begin
    if (backward_valid[0]) begin
      if (!backward_tag[0].col[2]) begin
        gather_q.w[backward_tag[0].col[1:0]] <= backward_x[0];
      end else begin
        gather_q.q[backward_tag[0].col[1:0]] <=
            $unsigned(backward_x[0][backward_tag[0].col[1:0]].re);
      end
      if (backward_tag[0].col == COL_W'(N_COLUMN - 1)) begin
        gather_q.side  <= bank_q[backward_tag[0].slot].side;
        gather_q.k_min <= bank_q[backward_tag[0].slot].k_min;
      end
    end
  end

  assign out_valid  = gather_valid_q;
  assign out_solved = gather_q;

endmodule
