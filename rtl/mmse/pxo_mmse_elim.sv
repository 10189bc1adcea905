// One substitution step of a solve column

module pxo_mmse_elim
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
#(
    parameter int unsigned PIVOT = 0,
    parameter bit BACKWARD = 1'b0,
    parameter int unsigned TAG_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                  in_valid,
    input logic                  in_valid_next,
    input logic    [  TAG_W-1:0] in_tag,
    input xvec_t                 in_x,
    input cplx_l_t [N_LAYER-1:0] in_coef_next,

    output logic              out_valid,
    output logic              out_valid_next,
    output logic  [TAG_W-1:0] out_tag,
    output logic  [TAG_W-1:0] out_tag_next,
    output xvec_t             out_x
);

  localparam int unsigned P_W = L_W + X_W;
  localparam int unsigned SUM_W = P_W + 1;
  localparam int unsigned SPLIT = X_W / 2;
  localparam int unsigned LOW_W = L_W + SPLIT + 1;
  localparam int unsigned HIGH_W = L_W + X_W - SPLIT;
  localparam logic signed [SUM_W-1:0] SUM_HALF = SUM_W'(1) <<< (L_F - 1);

  typedef struct packed {
    logic signed [LOW_W-1:0]  low;
    logic signed [HIGH_W-1:0] high;
  } partial_t;

  typedef struct packed {
    partial_t rr;
    partial_t ii;
    partial_t ri;
    partial_t ir;
  } products_t;

  typedef struct packed {
    logic signed [SPLIT:0]       low;
    logic signed [X_W-SPLIT-1:0] high;
  } operand_t;

  typedef struct packed {
    logic signed [SUM_W-1:0] im;
    logic signed [SUM_W-1:0] re;
  } sum_t;

  typedef struct packed {
    logic signed [SUM_W-L_F-1:0] im;
    logic signed [SUM_W-L_F-1:0] re;
  } update_t;

  logic [2:0] valid_q;
  logic [TAG_W-1:0] tag_q[3];
  xvec_t x_q[3];
  cplx_l_t [N_LAYER-1:0] coef_q;
  products_t [N_LAYER-1:0] product_q;
  update_t [N_LAYER-1:0] update_q;
  sum_t [N_LAYER-1:0] product_sum;
  logic [N_LAYER-1:0] row_used;
  operand_t pivot_re;
  operand_t pivot_im;

  // Split the pivot entry into halves
  assign pivot_re.low  = $signed({1'b0, in_x[PIVOT].re[SPLIT-1:0]});
  assign pivot_re.high = $signed(in_x[PIVOT].re[X_W-1:SPLIT]);
  assign pivot_im.low  = $signed({1'b0, in_x[PIVOT].im[SPLIT-1:0]});
  assign pivot_im.high = $signed(in_x[PIVOT].im[X_W-1:SPLIT]);

  function automatic logic signed [SUM_W-1:0] join_halves(partial_t part);
    return (SUM_W'(part.high) <<< SPLIT) + SUM_W'(part.low);
  endfunction

  // Rows that this step updates
  always_comb begin
    for (int unsigned i = 0; i < N_LAYER; i++) begin
      row_used[i] = BACKWARD ? (i < PIVOT) : (i > PIVOT);
    end
  end

  // Track valid through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], in_valid};
    end
  end

  // Take the coefficients a cycle ahead of their item
  // The bank read by tag sits in front of the multipliers otherwise, and the tag drives every
  // coefficient bit of the three bank slots.
  always_ff @(posedge clk) begin
    if (in_valid_next) begin
      coef_q <= in_coef_next;
    end
  end

  // Multiply each half of the pivot entry by each row's coefficient
  // A full 26 x 32 product misses the clock, so the halves are joined in the sum stage.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        if (row_used[i]) begin
          product_q[i].rr.low  <= LOW_W'(coef_q[i].re) * LOW_W'(pivot_re.low);
          product_q[i].rr.high <= HIGH_W'(coef_q[i].re) * HIGH_W'(pivot_re.high);
          product_q[i].ii.low  <= LOW_W'(coef_q[i].im) * LOW_W'(pivot_im.low);
          product_q[i].ii.high <= HIGH_W'(coef_q[i].im) * HIGH_W'(pivot_im.high);
          product_q[i].ri.low  <= LOW_W'(coef_q[i].re) * LOW_W'(pivot_im.low);
          product_q[i].ri.high <= HIGH_W'(coef_q[i].re) * HIGH_W'(pivot_im.high);
          product_q[i].ir.low  <= LOW_W'(coef_q[i].im) * LOW_W'(pivot_re.low);
          product_q[i].ir.high <= HIGH_W'(coef_q[i].im) * HIGH_W'(pivot_re.high);
        end else begin
          product_q[i] <= '0;
        end
      end
      tag_q[0] <= in_tag;
      x_q[0]   <= in_x;
    end
  end

  // Join the halves and sum the products, conjugating the coefficient on the backward pass
  always_comb begin
    for (int unsigned i = 0; i < N_LAYER; i++) begin
      if (BACKWARD) begin
        product_sum[i].re = join_halves(product_q[i].rr) + join_halves(product_q[i].ii) + SUM_HALF;
        product_sum[i].im = join_halves(product_q[i].ri) - join_halves(product_q[i].ir) + SUM_HALF;
      end else begin
        product_sum[i].re = join_halves(product_q[i].rr) - join_halves(product_q[i].ii) + SUM_HALF;
        product_sum[i].im = join_halves(product_q[i].ri) + join_halves(product_q[i].ir) + SUM_HALF;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        update_q[i].re <= $signed(product_sum[i].re[SUM_W-1:L_F]);
        update_q[i].im <= $signed(product_sum[i].im[SUM_W-1:L_F]);
      end
      tag_q[1] <= tag_q[0];
      x_q[1]   <= x_q[0];
    end
  end

  // Subtract and saturate
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        if (row_used[i]) begin
          x_q[2][i].re <= X_W'(pxo_sat(64'(x_q[1][i].re) - 64'(update_q[i].re), X_W));
          x_q[2][i].im <= X_W'(pxo_sat(64'(x_q[1][i].im) - 64'(update_q[i].im), X_W));
        end else begin
          x_q[2][i] <= x_q[1][i];
        end
      end
      tag_q[2] <= tag_q[1];
    end
  end

  assign out_valid = valid_q[2];
  assign out_tag = tag_q[2];
  assign out_valid_next = valid_q[1];
  assign out_tag_next = tag_q[1];
  assign out_x = x_q[2];

endmodule
