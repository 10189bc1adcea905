// Normalization of the CP correlation and threshold compare

module pxo_trk_norm
  import pxo_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic                          in_valid,
    input logic signed [   CP_SUM_W-1:0] in_re,
    input logic signed [   CP_SUM_W-1:0] in_im,
    input logic        [CP_ENERGY_W-1:0] in_energy,
    input logic        [            7:0] thr,

    output logic                     out_valid,
    output logic signed [NORM_W-1:0] out_re,
    output logic signed [NORM_W-1:0] out_im,
    output logic                     out_pass
);

  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned SQ_W = 2 * NORM_W;
  localparam int unsigned TE_W = 8 + NORM_ENERGY_W;
  localparam int unsigned CMP_W = 2 * TE_W + 4;

  // Stage 1: shift from the leading one of the energy
  logic        [SHIFT_W-1:0] shift;

  always_comb begin
    shift = '0;
    for (int unsigned b = NORM_ENERGY_W; b < CP_ENERGY_W; b++) begin
      if (in_energy[b]) begin
        shift = SHIFT_W'(b - NORM_ENERGY_W + 1);
      end
    end
  end

  logic                            shift_valid_q;
  logic        [      SHIFT_W-1:0] shift_q;
  logic signed [     CP_SUM_W-1:0] shift_re_q;
  logic signed [     CP_SUM_W-1:0] shift_im_q;
  logic        [  CP_ENERGY_W-1:0] shift_energy_q;
  logic        [              7:0] shift_thr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_valid_q <= 1'b0;
    end else if (clear) begin
      shift_valid_q <= 1'b0;
    end else begin
      shift_valid_q <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      shift_q        <= shift;
      shift_re_q     <= in_re;
      shift_im_q     <= in_im;
      shift_energy_q <= in_energy;
      shift_thr_q    <= thr;
    end
  end

  // Stage 2: scaled values
  logic                            scaled_valid_q;
  logic signed [       NORM_W-1:0] scaled_re_q;
  logic signed [       NORM_W-1:0] scaled_im_q;
  logic        [NORM_ENERGY_W-1:0] scaled_energy_q;
  logic        [              7:0] scaled_thr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scaled_valid_q <= 1'b0;
    end else if (clear) begin
      scaled_valid_q <= 1'b0;
    end else begin
      scaled_valid_q <= shift_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (shift_valid_q) begin
      scaled_re_q     <= NORM_W'(shift_re_q >>> shift_q);
      scaled_im_q     <= NORM_W'(shift_im_q >>> shift_q);
      scaled_energy_q <= NORM_ENERGY_W'(shift_energy_q >> shift_q);
      scaled_thr_q    <= shift_thr_q;
    end
  end

  // Stage 3: squares and the threshold product
  logic                     square_valid_q;
  logic        [  SQ_W-1:0] square_re_q;
  logic        [  SQ_W-1:0] square_im_q;
  logic        [  TE_W-1:0] square_te_q;
  logic                     square_zero_q;
  logic signed [NORM_W-1:0] square_c_re_q;
  logic signed [NORM_W-1:0] square_c_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_valid_q <= 1'b0;
    end else if (clear) begin
      square_valid_q <= 1'b0;
    end else begin
      square_valid_q <= scaled_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (scaled_valid_q) begin
      square_re_q   <= $unsigned(SQ_W'(scaled_re_q) * SQ_W'(scaled_re_q));
      square_im_q   <= $unsigned(SQ_W'(scaled_im_q) * SQ_W'(scaled_im_q));
      square_te_q   <= TE_W'(scaled_thr_q) * TE_W'(scaled_energy_q);
      square_zero_q <= (scaled_energy_q == '0);
      square_c_re_q <= scaled_re_q;
      square_c_im_q <= scaled_im_q;
    end
  end

  // Stage 4: magnitude sum and the squared threshold
  logic                     mag_valid_q;
  logic        [ CMP_W-1:0] mag_q;
  logic        [2*TE_W-1:0] mag_te2_q;
  logic                     mag_zero_q;
  logic signed [NORM_W-1:0] mag_c_re_q;
  logic signed [NORM_W-1:0] mag_c_im_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mag_valid_q <= 1'b0;
    end else if (clear) begin
      mag_valid_q <= 1'b0;
    end else begin
      mag_valid_q <= square_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (square_valid_q) begin
      mag_q      <= (CMP_W'(square_re_q) + CMP_W'(square_im_q)) << 18;
      mag_te2_q  <= (2 * TE_W)'(square_te_q) * (2 * TE_W)'(square_te_q);
      mag_zero_q <= square_zero_q;
      mag_c_re_q <= square_c_re_q;
      mag_c_im_q <= square_c_im_q;
    end
  end

  // Stage 5: compare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_pass  <= 1'b0;
      out_re    <= '0;
      out_im    <= '0;
    end else if (clear) begin
      out_valid <= 1'b0;
    end else begin
      out_valid <= mag_valid_q;
      if (mag_valid_q) begin
        out_pass <= !mag_zero_q && (CMP_W'(mag_te2_q) <= mag_q);
        out_re   <= mag_c_re_q;
        out_im   <= mag_c_im_q;
      end
    end
  end

endmodule
