// Reciprocal by table and one Newton step

module pxo_mmse_recip
  import pxo_mmse_pkg::*;
#(
    parameter int unsigned SIDE_W = 1
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic              in_valid,
    input logic [   R_W-1:0] in_value,
    input logic [SIDE_W-1:0] in_side,

    output logic              out_valid,
    output logic [   R_W-1:0] out_r,
    output logic [   K_W-1:0] out_k,
    output logic [SIDE_W-1:0] out_side
);

  localparam int unsigned M_W = 24;
  localparam int unsigned T_W = M_W + TABLE_W;
  localparam int unsigned V_W = 25;
  localparam int unsigned P_W = TABLE_W + V_W;
  localparam logic [T_W:0] HALF_T = (T_W + 1)'(1'b1) << (TABLE_W - 1);
  localparam logic [P_W-1:0] HALF_P = P_W'(1'b1) << (TABLE_W - 1);

  logic [RECIP_LAT-1:0]             valid_q;

  logic [      M_W-1:0]             norm_s1;
  logic [      K_W-1:0]             k_s1;
  logic [      M_W-1:0]             norm_s2;
  logic [  TABLE_W-1:0]             seed_s2;
  logic [      K_W-1:0]             k_s2;
  logic [      T_W-1:0]             product_s3;
  logic [  TABLE_W-1:0]             seed_s3;
  logic [      K_W-1:0]             k_s3;
  logic [      V_W-1:0]             correction_s4;
  logic [  TABLE_W-1:0]             seed_s4;
  logic [      K_W-1:0]             k_s4;
  logic [      P_W-1:0]             product_s5;
  logic [      K_W-1:0]             k_s5;
  logic [      R_W-1:0]             r_s6;
  logic [      K_W-1:0]             k_s6;

  logic [RECIP_LAT-1:0][SIDE_W-1:0] side_q;

  logic [      K_W-1:0]             k_in;
  logic [  TABLE_W-1:0]             seed_lookup;
  logic [        T_W:0]             error_s3;

  // Track valid through the stages
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[RECIP_LAT-2:0], in_valid};
    end
  end

  // Normalize to a leading one at bit 23
  assign k_in = K_W'(bit_length(64'(in_value)) - 7'd1);

  always_ff @(posedge clk) begin
    if (in_valid) begin
      norm_s1 <= in_value << (K_W'(M_W - 1) - k_in);
      k_s1 <= k_in;
    end
  end

  // Look up the seed
  pxo_mmse_recip_table u_table (
      .index(norm_s1[M_W-2-:TABLE_BITS]),
      .value(seed_lookup)
  );

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      norm_s2 <= norm_s1;
      seed_s2 <= seed_lookup;
      k_s2 <= k_s1;
    end
  end

  // Multiply the operand by the seed
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      product_s3 <= T_W'(norm_s2) * T_W'(seed_s2);
      seed_s3 <= seed_s2;
      k_s3 <= k_s2;
    end
  end

  // Form the rounded correction 2 - m y0
  assign error_s3 = (T_W + 1)'(1'b1) << T_W;

  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      correction_s4 <= V_W'((error_s3 - (T_W + 1)'(product_s3) + HALF_T) >> TABLE_W);
      seed_s4 <= seed_s3;
      k_s4 <= k_s3;
    end
  end

  // Apply the correction
  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      product_s5 <= P_W'(seed_s4) * P_W'(correction_s4);
      k_s5 <= k_s4;
    end
  end

  // Round the result
  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      r_s6 <= R_W'((product_s5 + HALF_P) >> TABLE_W);
      k_s6 <= k_s5;
    end
  end

  // Carry the side band with its operand
  always_ff @(posedge clk) begin
    if (in_valid) begin
      side_q[0] <= in_side;
    end
    for (int unsigned stage = 1; stage < RECIP_LAT; stage++) begin
      if (valid_q[stage-1]) begin
        side_q[stage] <= side_q[stage-1];
      end
    end
  end

  assign out_valid = valid_q[RECIP_LAT-1];
  assign out_r = r_s6;
  assign out_k = k_s6;
  assign out_side = side_q[RECIP_LAT-1];

endmodule
