// Gram matrix over four antennas

module pxo_mmse_gram
  import pxo_pkg::*;
  import pxo_mmse_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Accepted set, layers beyond the count already zeroed
    input logic                               in_valid,
    input cplx16_t   [N_LAYER-1:0][N_ANT-1:0] in_h,
    input exp_t                               in_h_exp,
    input exp_t                               in_nv_exp,
    input logic      [  N_ANT-1:0][     15:0] in_nv,
    input logic      [       15:0]            in_noise_floor,
    input set_meta_t                          in_meta,

    // Gram matrix and the held set
    output logic                               out_valid,
    output cplx_g_t   [  N_TRI-1:0]            out_gram,
    output cplx16_t   [N_LAYER-1:0][N_ANT-1:0] out_h,
    output exp_t                               out_h_exp,
    output exp_t                               out_nv_exp,
    output logic      [   NM_W-1:0]            out_noise,
    output set_meta_t                          out_meta
);

  localparam int unsigned P_W = 2 * SAMPLE_W;
  localparam logic signed [G_W-1:0] ZERO = '0;

  typedef struct packed {
    logic signed [P_W-1:0] rr;
    logic signed [P_W-1:0] ii;
    logic signed [P_W-1:0] ri;
    logic signed [P_W-1:0] ir;
  } products_t;

  cplx16_t [N_LAYER-1:0][N_ANT-1:0] h_q;
  exp_t h_exp_q;
  exp_t nv_exp_q;
  logic [N_ANT-1:0][15:0] nv_q;
  logic [15:0] floor_q;
  set_meta_t meta_q;
  logic [NM_W-1:0] noise_q;

  logic issue_q;
  logic [ANT_W-1:0] antenna_q;
  logic noise_valid_q;
  logic product_valid_q;
  logic product_first_q;
  logic product_last_q;
  products_t [N_TRI-1:0] product_q;
  cplx_g_t [N_TRI-1:0] gram_q;
  logic done_q;

  logic [NM_W-1:0] noise_sum;
  cplx16_t [N_LAYER-1:0] antenna_h;
  logic [NM_W-1:0] noise_min;

  // Hold the set
  always_ff @(posedge clk) begin
    if (in_valid) begin
      h_q <= in_h;
      h_exp_q <= in_h_exp;
      nv_exp_q <= in_nv_exp;
      nv_q <= in_nv;
      floor_q <= in_noise_floor;
      meta_q <= in_meta;
    end
  end

  // Step through the antennas
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= 1'b0;
      antenna_q <= '0;
      noise_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q <= 1'b0;
      done_q <= 1'b0;
    end else if (clear) begin
      issue_q <= 1'b0;
      antenna_q <= '0;
      noise_valid_q <= 1'b0;
      product_valid_q <= 1'b0;
      product_first_q <= 1'b0;
      product_last_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      if (in_valid) begin
        issue_q   <= 1'b1;
        antenna_q <= '0;
      end else if (issue_q) begin
        issue_q   <= (antenna_q != ANT_W'(N_ANT - 1));
        antenna_q <= antenna_q + 1'b1;
      end
      noise_valid_q <= in_valid;
      product_valid_q <= issue_q;
      product_first_q <= issue_q && (antenna_q == '0);
      product_last_q <= issue_q && (antenna_q == ANT_W'(N_ANT - 1));
      done_q <= product_valid_q && product_last_q;
    end
  end

  // Sum and floor the noise variances
  assign noise_sum = NM_W'(nv_q[0]) + NM_W'(nv_q[1]) + NM_W'(nv_q[2]) + NM_W'(nv_q[3]);
  assign noise_min = {floor_q, 2'b00};

  always_ff @(posedge clk) begin
    if (noise_valid_q) begin
      noise_q <= (noise_sum > noise_min) ? noise_sum : noise_min;
    end
  end

  // Multiply one antenna's entries
  always_comb begin
    for (int unsigned v = 0; v < N_LAYER; v++) begin
      antenna_h[v] = h_q[v][antenna_q];
    end
  end

  always_ff @(posedge clk) begin
    if (issue_q) begin
      for (int unsigned i = 0; i < N_LAYER; i++) begin
        for (int unsigned j = 0; j <= i; j++) begin
          product_q[tri_index(i, j)].rr <= P_W'(antenna_h[i].re) * P_W'(antenna_h[j].re);
          product_q[tri_index(i, j)].ii <= P_W'(antenna_h[i].im) * P_W'(antenna_h[j].im);
          if (i == j) begin
            product_q[tri_index(i, j)].ri <= '0;
            product_q[tri_index(i, j)].ir <= '0;
          end else begin
            product_q[tri_index(i, j)].ri <= P_W'(antenna_h[i].re) * P_W'(antenna_h[j].im);
            product_q[tri_index(i, j)].ir <= P_W'(antenna_h[i].im) * P_W'(antenna_h[j].re);
          end
        end
      end
    end
  end

  // Accumulate conj(h_i) h_j
  always_ff @(posedge clk) begin
    if (product_valid_q) begin
      for (int unsigned n = 0; n < N_TRI; n++) begin
        gram_q[n].re <= (product_first_q ? ZERO : gram_q[n].re)
            + G_W'(product_q[n].rr) + G_W'(product_q[n].ii);
        gram_q[n].im <= (product_first_q ? ZERO : gram_q[n].im)
            + G_W'(product_q[n].ri) - G_W'(product_q[n].ir);
      end
    end
  end

  assign out_valid = done_q;
  assign out_gram = gram_q;
  assign out_h = h_q;
  assign out_h_exp = h_exp_q;
  assign out_nv_exp = nv_exp_q;
  assign out_noise = noise_q;
  assign out_meta = meta_q;

endmodule
