// Block scaling of the Gram matrix

module pxo_mmse_norm
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                               in_valid,
    input cplx_g_t   [  N_TRI-1:0]            in_gram,
    input cplx16_t   [N_LAYER-1:0][N_ANT-1:0] in_h,
    input exp_t                               in_h_exp,
    input exp_t                               in_nv_exp,
    input logic      [   NM_W-1:0]            in_noise,
    input set_meta_t                          in_meta,

    output logic       out_valid,
    output ldl_state_t out_state,
    output side_t      out_side
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned PRE_W = A_W + 2;
  localparam int signed MANTISSA_TOP = 21;
  localparam logic signed [PRE_W-1:0] ONE = PRE_W'(1);
  localparam int signed G_SHIFT_MAX = 40;
  localparam int signed S_SHIFT_MAX = 24;
  localparam int signed B_SHIFT_MAX = 24;

  typedef struct packed {
    logic signed [PRE_W-1:0] im;
    logic signed [PRE_W-1:0] re;
  } pre_t;

  logic [STAGES-1:0] valid_q;

  cplx_g_t [N_TRI-1:0] gram_q;
  side_t side_q;
  exp_t h_exp_q;
  exp_t nv_exp_q;
  logic [N_LAYER-1:0] active_q;
  logic [G_W-1:0] diag_mask_q;

  logic [6:0] gram_length_q;
  shift_t noise_length_q;
  shift_t noise_exp_q;

  shift_t g_shift_q;
  shift_t s_shift_q;

  pre_t [N_TRI-1:0] pre_q;
  logic [PRE_W-1:0] noise_pre_q;

  ldl_state_t state_q;

  logic [G_W-1:0] diag_mask;
  logic [N_LAYER-1:0] active;
  shift_t noise_exp;
  shift_t top;
  shift_t block_exp;
  shift_t b_exp;
  // The rounded load is below 2^22, so its top bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [PRE_W-1:0] noise_round;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [A_W-1:0] noise_load;

  // Track valid through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[STAGES-2:0], in_valid};
    end
  end

  // Gather the diagonal bits of the active layers. Their OR has the bit length of the
  // largest diagonal element, which is all the block exponent needs.
  always_comb begin
    diag_mask = '0;
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      active[v] = (v < 32'(in_meta.layers));
      if (active[v]) begin
        diag_mask = diag_mask | $unsigned(in_gram[tri_index(v, v)].re);
      end
    end
  end

  // Hold the set while it is scaled, which takes fewer cycles than the accept gap
  always_ff @(posedge clk) begin
    if (in_valid) begin
      gram_q <= in_gram;
      side_q.meta <= in_meta;
      side_q.h <= in_h;
      side_q.noise <= in_noise;
      h_exp_q <= in_h_exp;
      nv_exp_q <= in_nv_exp;
      active_q <= active;
      diag_mask_q <= diag_mask;
    end
  end

  // Measure both magnitudes
  assign noise_exp = shift_t'(nv_exp_q) - shift_t'(2) - (shift_t'(h_exp_q) <<< 1);

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      gram_length_q <= bit_length(64'(diag_mask_q));
      noise_length_q <= shift_t'(bit_length(64'(side_q.noise)));
      noise_exp_q <= noise_exp;
    end
  end

  // Choose the block exponent and the shifts
  always_comb begin
    top = shift_t'(gram_length_q);
    if ((side_q.noise != '0) && (noise_length_q + noise_exp_q > top)) begin
      top = noise_length_q + noise_exp_q;
    end
    block_exp = top - shift_t'(MANTISSA_TOP);
    b_exp = ((top + shift_t'(1)) >>> 1) - shift_t'(MANTISSA_TOP);
  end

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      g_shift_q <= (block_exp > shift_t'(G_SHIFT_MAX)) ? shift_t'(G_SHIFT_MAX) : block_exp;
      s_shift_q <= (block_exp - noise_exp_q > shift_t'(S_SHIFT_MAX)) ? shift_t'(S_SHIFT_MAX)
          : block_exp - noise_exp_q;
      side_q.b_shift <= (b_exp > shift_t'(B_SHIFT_MAX)) ? shift_t'(B_SHIFT_MAX) : b_exp;
      side_q.e_shift <= block_exp - shift_t'(2) - noise_exp_q;
      side_q.exp_base <= -(top >>> 1) - shift_t'(h_exp_q);
    end
  end

  // Shift to one bit above the result
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned n = 0; n < N_TRI; n++) begin
        if (g_shift_q > 0) begin
          pre_q[n].re <= PRE_W'(gram_q[n].re >>> (g_shift_q - shift_t'(1)));
          pre_q[n].im <= PRE_W'(gram_q[n].im >>> (g_shift_q - shift_t'(1)));
        end else begin
          pre_q[n].re <= PRE_W'(gram_q[n].re <<< (-g_shift_q));
          pre_q[n].im <= PRE_W'(gram_q[n].im <<< (-g_shift_q));
        end
      end
      if (s_shift_q > 0) begin
        noise_pre_q <= PRE_W'(side_q.noise) >> (s_shift_q - shift_t'(1));
      end else begin
        noise_pre_q <= PRE_W'(side_q.noise) << (-s_shift_q);
      end
    end
  end

  // Round and add the noise load
  assign noise_round = (s_shift_q > 0) ? ((noise_pre_q + PRE_W'(1'b1)) >> 1) : noise_pre_q;
  assign noise_load  = $signed(A_W'(noise_round));

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      state_q <= '0;
      state_q.active <= active_q;
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        for (int unsigned j = 0; j <= i; j++) begin
          if (i == j) begin
            if (!active_q[i]) begin
              state_q.s[tri_index(i, j)].re <= A_W'(UNIT);
            end else if (g_shift_q > 0) begin
              state_q.s[tri_index(i, j)].re <= A_W'((pre_q[tri_index(i, j)].re + ONE) >>> 1) +
                  noise_load;
            end else begin
              state_q.s[tri_index(i, j)].re <= A_W'(pre_q[tri_index(i, j)].re) + noise_load;
            end
          end else if (g_shift_q > 0) begin
            state_q.s[tri_index(i, j)].re <= A_W'((pre_q[tri_index(i, j)].re + ONE) >>> 1);
            state_q.s[tri_index(i, j)].im <= A_W'((pre_q[tri_index(i, j)].im + ONE) >>> 1);
          end else begin
            state_q.s[tri_index(i, j)].re <= A_W'(pre_q[tri_index(i, j)].re);
            state_q.s[tri_index(i, j)].im <= A_W'(pre_q[tri_index(i, j)].im);
          end
        end
      end
    end
  end

  assign out_valid = valid_q[4];
  assign out_state = state_q;
  assign out_side  = side_q;

endmodule
