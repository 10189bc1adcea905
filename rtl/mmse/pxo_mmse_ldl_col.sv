// One column of the LDL factorization

module pxo_mmse_ldl_col
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
#(
    parameter int unsigned COL = 0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic       in_valid,
    input ldl_state_t in_state,

    output logic       out_valid,
    output ldl_state_t out_state
);

  localparam int unsigned ROWS = N_LAYER - 1 - COL;
  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned LP_W = A_W + R_W + 1;
  localparam int unsigned SP_W = L_W + A_W;
  localparam int unsigned SUM_W = SP_W + 1;
  localparam int unsigned SPLIT = A_W / 2;
  localparam int unsigned LOW_W = L_W + SPLIT + 1;
  localparam int unsigned HIGH_W = L_W + A_W - SPLIT;
  localparam logic signed [A_W-1:0] A_ZERO = '0;
  localparam logic signed [LP_W-1:0] LP_ONE = LP_W'(1);
  localparam logic signed [SUM_W-1:0] SUM_HALF = SUM_W'(1) <<< (L_F - 1);

  typedef struct packed {
    logic signed [LOW_W-1:0]  low;
    logic signed [HIGH_W-1:0] high;
  } partial_t;

  typedef struct packed {
    partial_t rr;
    partial_t ii;
    partial_t ir;
    partial_t ri;
  } schur_products_t;

  typedef struct packed {
    logic signed [SPLIT:0]       low;
    logic signed [A_W-SPLIT-1:0] high;
  } operand_t;

  typedef struct packed {
    operand_t im;
    operand_t re;
  } cplx_operand_t;

  function automatic logic signed [SUM_W-1:0] join_halves(partial_t part);
    return (SUM_W'(part.high) <<< SPLIT) + SUM_W'(part.low);
  endfunction

  typedef struct packed {
    logic signed [LP_W-1:0] im;
    logic signed [LP_W-1:0] re;
  } l_wide_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } sum_t;

  typedef struct packed {
    logic signed [SUM_W-L_F-1:0] im;
    logic signed [SUM_W-L_F-1:0] re;
  } update_t;

  logic pivot_valid_q;
  logic [R_W-1:0] pivot_q;
  logic clamp_q;

  logic recip_valid;
  logic [R_W-1:0] recip_r;
  logic [K_W-1:0] recip_k;
  logic recip_clamp;

  ldl_state_t head;
  logic fifo_pop;
  logic fifo_in_ready;
  logic fifo_out_valid;
  logic fifo_full;
  logic fifo_empty;
  logic [$clog2(FIFO_DEPTH + 1)-1:0] fifo_count;
  logic unused_fifo_flags;

  logic pivot_low;
  logic signed [A_W-1:0] pivot_value;
  logic [FLOOR_W-1:0] floor_value;
  ldl_state_t held_state;

  // Take the floors of all columns from the diagonal before the first column
  always_comb begin
    held_state = in_state;
    if (COL == 0) begin
      for (int unsigned v = 0; v < N_LAYER; v++) begin
        held_state.floor[v] = pivot_floor(in_state.s[tri_index(v, v)].re);
      end
    end
  end

  // Clamp the pivot
  assign floor_value = held_state.floor[COL];
  assign pivot_value = in_state.s[tri_index(COL, COL)].re;
  assign pivot_low   = in_state.active[COL] && (pivot_value < $signed(A_W'(floor_value)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pivot_valid_q <= 1'b0;
    end else if (clear) begin
      pivot_valid_q <= 1'b0;
    end else begin
      pivot_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      pivot_q <= pivot_low ? R_W'(floor_value) : $unsigned(pivot_value);
      clamp_q <= pivot_low;
    end
  end

  // Invert the pivot, with its clamp flag beside it
  pxo_mmse_recip #(
      .SIDE_W(1)
  ) u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (pivot_valid_q),
      .in_value (pivot_q),
      .in_side  (clamp_q),
      .out_valid(recip_valid),
      .out_r    (recip_r),
      .out_k    (recip_k),
      .out_side (recip_clamp)
  );

  // Keep the held state in flops, because it is read at fixed offsets from its
  // push. The accept spacing keeps the FIFO below full, so only the checker
  // reads its flags.
  assign unused_fifo_flags = ^{fifo_in_ready, fifo_out_valid, fifo_full, fifo_empty, fifo_count};

  if (ROWS == 0) begin : g_last

    // Hold the state while the pivot is inverted
    assign fifo_pop = recip_valid;

    pxo_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH($bits(ldl_state_t)),
        .FLOPS(1'b1)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (in_valid),
        .in_ready (fifo_in_ready),
        .in_data  (held_state),
        .out_valid(fifo_out_valid),
        .out_ready(fifo_pop),
        .out_data (head),
        .full     (fifo_full),
        .empty    (fifo_empty),
        .count    (fifo_count)
    );

    always_comb begin
      out_state = head;
      out_state.r[COL] = recip_r;
      out_state.k[COL] = recip_k;
      out_state.clamp = head.clamp || recip_clamp;
    end

    assign out_valid = recip_valid;

  end else begin : g_column

    logic [4:0] valid_q;
    logic [R_W-1:0] r_q[3];
    logic [K_W-1:0] k_q[3];
    logic [4:0] clamp_pipe_q;
    l_wide_t [ROWS-1:0] l_product_q;
    l_wide_t [ROWS-1:0] l_pre_q;
    cplx_l_t [ROWS-1:0] l_q;
    cplx_l_t [ROWS-1:0] l_hold_q[2];
    schur_products_t [N_LAYER-1:0][N_LAYER-1:0] schur_product_q;
    update_t [N_LAYER-1:0][N_LAYER-1:0] update_q;
    sum_t [N_LAYER-1:0][N_LAYER-1:0] product_sum;
    cplx_a_t [N_LAYER-1:0] pivot_column;
    cplx_operand_t [N_LAYER-1:0] pivot_operand;
    cplx_a_t [N_LAYER-1:0][N_LAYER-1:0] trailing;
    cplx_a_t [N_LAYER-1:0][N_LAYER-1:0] updated;
    logic signed [R_W:0] recip_signed;
    ldl_state_t state_q;

    // Track valid after the reciprocal
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else if (clear) begin
        valid_q <= '0;
      end else begin
        valid_q <= {valid_q[3:0], recip_valid};
      end
    end

    // Carry the clamp flag beside the arithmetic
    always_ff @(posedge clk) begin
      if (recip_valid) begin
        clamp_pipe_q[0] <= recip_clamp;
      end
      for (int unsigned stage = 1; stage <= 4; stage++) begin
        if (valid_q[stage-1]) begin
          clamp_pipe_q[stage] <= clamp_pipe_q[stage-1];
        end
      end
    end

    // Hold the state until the update
    assign fifo_pop = valid_q[4];

    pxo_fifo #(
        .DEPTH(FIFO_DEPTH),
        .WIDTH($bits(ldl_state_t)),
        .FLOPS(1'b1)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (clear),
        .in_valid (in_valid),
        .in_ready (fifo_in_ready),
        .in_data  (held_state),
        .out_valid(fifo_out_valid),
        .out_ready(fifo_pop),
        .out_data (head),
        .full     (fifo_full),
        .empty    (fifo_empty),
        .count    (fifo_count)
    );

    // Multiply the column by the reciprocal
    assign recip_signed = $signed({1'b0, recip_r});

    always_ff @(posedge clk) begin
      if (recip_valid) begin
        for (int unsigned n = 0; n < ROWS; n++) begin
          l_product_q[n].re <= LP_W'(pivot_column[COL+1+n].re) * LP_W'(recip_signed);
          l_product_q[n].im <= LP_W'(pivot_column[COL+1+n].im) * LP_W'(recip_signed);
        end
        r_q[0] <= recip_r;
        k_q[0] <= recip_k;
      end
    end

    // Shift to one bit above the multiplier
    always_ff @(posedge clk) begin
      if (valid_q[0]) begin
        for (int unsigned n = 0; n < ROWS; n++) begin
          l_pre_q[n].re <= l_product_q[n].re >>> (6'(k_q[0]) + 6'(E_FRAC - L_F - 1));
          l_pre_q[n].im <= l_product_q[n].im >>> (6'(k_q[0]) + 6'(E_FRAC - L_F - 1));
        end
        r_q[1] <= r_q[0];
        k_q[1] <= k_q[0];
      end
    end

    // Round and saturate the multipliers
    l_wide_t [ROWS-1:0] l_round;

    always_comb begin
      for (int unsigned n = 0; n < ROWS; n++) begin
        l_round[n].re = (l_pre_q[n].re + LP_ONE) >>> 1;
        l_round[n].im = (l_pre_q[n].im + LP_ONE) >>> 1;
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[1]) begin
        for (int unsigned n = 0; n < ROWS; n++) begin
          l_q[n].re <= L_W'(pxo_sat(64'(l_round[n].re), L_W));
          l_q[n].im <= L_W'(pxo_sat(64'(l_round[n].im), L_W));
        end
        r_q[2] <= r_q[1];
        k_q[2] <= k_q[1];
      end
    end

    // Take column COL of the held matrix
    always_comb begin
      for (int unsigned k = 0; k < N_LAYER; k++) begin
        pivot_column[k] = (k > COL) ? head.s[tri_index(k, COL)] : '0;
      end
    end

    // Split the column into halves
    always_comb begin
      for (int unsigned k = 0; k < N_LAYER; k++) begin
        pivot_operand[k].re.low  = $signed({1'b0, pivot_column[k].re[SPLIT-1:0]});
        pivot_operand[k].re.high = $signed(pivot_column[k].re[A_W-1:SPLIT]);
        pivot_operand[k].im.low  = $signed({1'b0, pivot_column[k].im[SPLIT-1:0]});
        pivot_operand[k].im.high = $signed(pivot_column[k].im[A_W-1:SPLIT]);
      end
    end

    // Form l(i) conj(s(k)) for the trailing block
    // A full 26 x 24 product behind the held-state read misses the clock, so each half of s(k)
    // is multiplied on its own and the halves are joined in the sum stage.
    always_ff @(posedge clk) begin
      if (valid_q[2]) begin
        schur_product_q <= '0;
        for (int unsigned k = COL + 1; k < N_LAYER; k++) begin
          for (int unsigned i = k; i < N_LAYER; i++) begin
            schur_product_q[i][k].rr.low <= LOW_W'(l_q[i-COL-1].re)
                * LOW_W'(pivot_operand[k].re.low);
            schur_product_q[i][k].rr.high <= HIGH_W'(l_q[i-COL-1].re)
                * HIGH_W'(pivot_operand[k].re.high);
            schur_product_q[i][k].ii.low <= LOW_W'(l_q[i-COL-1].im)
                * LOW_W'(pivot_operand[k].im.low);
            schur_product_q[i][k].ii.high <= HIGH_W'(l_q[i-COL-1].im)
                * HIGH_W'(pivot_operand[k].im.high);
            schur_product_q[i][k].ir.low <= LOW_W'(l_q[i-COL-1].im)
                * LOW_W'(pivot_operand[k].re.low);
            schur_product_q[i][k].ir.high <= HIGH_W'(l_q[i-COL-1].im)
                * HIGH_W'(pivot_operand[k].re.high);
            schur_product_q[i][k].ri.low <= LOW_W'(l_q[i-COL-1].re)
                * LOW_W'(pivot_operand[k].im.low);
            schur_product_q[i][k].ri.high <= HIGH_W'(l_q[i-COL-1].re)
                * HIGH_W'(pivot_operand[k].im.high);
          end
        end
        l_hold_q[0] <= l_q;
      end
    end

    // Join the halves, sum and round the products
    always_comb begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        for (int unsigned k = 0; k < N_LAYER; k++) begin
          product_sum[i][k].re = join_halves(schur_product_q[i][k].rr) +
              join_halves(schur_product_q[i][k].ii) + SUM_HALF;
          product_sum[i][k].im = join_halves(schur_product_q[i][k].ir) -
              join_halves(schur_product_q[i][k].ri) + SUM_HALF;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[3]) begin
        for (int unsigned i = 0; i < N_LAYER; i++) begin
          for (int unsigned k = 0; k < N_LAYER; k++) begin
            update_q[i][k].re <= $signed(product_sum[i][k].re[SUM_W-1:L_F]);
            update_q[i][k].im <= $signed(product_sum[i][k].im[SUM_W-1:L_F]);
          end
        end
        l_hold_q[1] <= l_hold_q[0];
      end
    end

    // Subtract from the trailing block
    always_comb begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        for (int unsigned k = 0; k < N_LAYER; k++) begin
          if ((k > COL) && (i >= k)) begin
            trailing[i][k] = head.s[tri_index(i, k)];
            updated[i][k].re = A_W'(pxo_sat(64'(trailing[i][k].re) - 64'(update_q[i][k].re), A_W));
            updated[i][k].im = (i == k) ? A_ZERO :
                A_W'(pxo_sat(64'(trailing[i][k].im) - 64'(update_q[i][k].im), A_W));
          end else begin
            trailing[i][k] = '0;
            updated[i][k]  = '0;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (valid_q[4]) begin
        state_q <= head;
        for (int unsigned k = COL + 1; k < N_LAYER; k++) begin
          for (int unsigned i = k; i < N_LAYER; i++) begin
            state_q.s[tri_index(i, k)] <= updated[i][k];
          end
        end
        for (int unsigned n = 0; n < ROWS; n++) begin
          state_q.l[l_index(COL+1+n, COL)] <= l_hold_q[1][n];
        end
        state_q.r[COL] <= r_q[2];
        state_q.k[COL] <= k_q[2];
        state_q.clamp  <= head.clamp || clamp_pipe_q[4];
      end
    end

    logic out_valid_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (clear) begin
        out_valid_q <= 1'b0;
      end else begin
        out_valid_q <= valid_q[4];
      end
    end

    assign out_valid = out_valid_q;
    assign out_state = state_q;

  end

endmodule
