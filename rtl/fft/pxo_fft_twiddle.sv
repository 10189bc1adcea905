// FFT twiddle lookup

module pxo_fft_twiddle
  import pxo_fft_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    input logic                valid,
    input logic [TW_EXP_W-1:0] exponent,

    output logic signed [TW_W-1:0] tw_re,
    output logic signed [TW_W-1:0] tw_im
);

  localparam int unsigned OCTANT = 1 << (TW_EXP_W - 3);

  logic        [          1:0] valid_q;
  logic        [          2:0] octant_q1;
  logic        [          2:0] octant_q2;
  logic        [TW_ADDR_W-1:0] addr_q1;
  logic        [ TW_MAG_W-1:0] rom_cos;
  logic        [ TW_MAG_W-1:0] rom_sin;
  logic        [ TW_MAG_W-1:0] cos_q2;
  logic        [ TW_MAG_W-1:0] sin_q2;
  logic        [TW_ADDR_W-1:0] rest;
  logic                        swap;
  logic                        negate_re;
  logic                        negate_im;
  logic signed [     TW_W-1:0] mag_re;
  logic signed [     TW_W-1:0] mag_im;

  // Track the valid lookups
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid};
    end
  end

  // Fold the exponent into the first octant
  assign rest = {1'b0, exponent[TW_EXP_W-4:0]};

  always_ff @(posedge clk) begin
    if (valid) begin
      octant_q1 <= exponent[TW_EXP_W-1-:3];
      addr_q1   <= exponent[TW_EXP_W-3] ? TW_ADDR_W'(OCTANT) - rest : rest;
    end
  end

  // Read the octant table
  pxo_fft_twiddle_rom u_rom (
      .addr     (addr_q1),
      .cos_value(rom_cos),
      .sin_value(rom_sin)
  );

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      octant_q2 <= octant_q1;
      cos_q2    <= rom_cos;
      sin_q2    <= rom_sin;
    end
  end

  // Unfold by swapping and negating
  assign swap      = octant_q2[0] ^ octant_q2[1];
  assign negate_re = octant_q2[1] ^ octant_q2[2];
  assign negate_im = !octant_q2[2];
  assign mag_re    = $signed(swap ? TW_W'(sin_q2) : TW_W'(cos_q2));
  assign mag_im    = $signed(swap ? TW_W'(cos_q2) : TW_W'(sin_q2));

  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      tw_re <= negate_re ? -mag_re : mag_re;
      tw_im <= negate_im ? -mag_im : mag_im;
    end
  end

endmodule
