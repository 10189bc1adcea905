// Framer phase rotation, peak and energy

module pxo_fram_rot
  import pxo_pkg::*;
  import pxo_fram_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic active,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    output logic           take,
    output logic           take_due,
    input  fram_tag_t      tag_q,
    input  fram_sym_info_t info_q,
    input  fram_rot_t      factor,

    output logic                   wr_en,
    output logic                   wr_parity,
    output logic     [INDEX_W-1:0] wr_index,
    output ant_vec_t               wr_vec,

    output logic                       done_valid,
    output logic                       done_parity,
    output logic signed    [ROT_W-1:0] done_rotation,
    output fram_sym_meta_t             done_meta
);

  localparam int unsigned N_MUL = 8;
  localparam int unsigned PRODUCT_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PRODUCT_W + 1;
  localparam int unsigned PEAK_W = SAMPLE_W - 1;
  localparam int unsigned ROT_FRAC = 15;
  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MAX = 16'sd32767;

  typedef enum logic [1:0] {
    PH_TAKE    = 2'd0,
    PH_SQUARE  = 2'd1,
    PH_ROT_LOW = 2'd2
  } rot_phase_e;

  typedef logic [PEAK_W-1:0] peak_t;

  // Round half up by 15 bits and saturate to a sample
  function automatic logic signed [SAMPLE_W-1:0] rnd_sat(input logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1 << (ROT_FRAC - 1))) >>> ROT_FRAC;
    if (rounded > SUM_W'(SAMPLE_MAX)) begin
      return SAMPLE_MAX;
    end
    if (rounded < -SUM_W'(SAMPLE_MAX)) begin
      return -SAMPLE_MAX;
    end
    return $signed(rounded[SAMPLE_W-1:0]);
  endfunction

  // Magnitude of a saturated sample
  function automatic peak_t magnitude(input logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? peak_t'(-value) : peak_t'(value);
  endfunction

  // Larger of two magnitudes
  function automatic peak_t larger(input peak_t first, input peak_t second);
    return (first > second) ? first : second;
  endfunction

  rot_phase_e                     phase_q;
  logic                           hold_valid_q;
  ant_vec_t                       hold_vec_q;
  logic                           take_v_q;
  ant_vec_t                       take_vec_q;
  fram_rot_t                      factor_q;

  logic signed    [ SAMPLE_W-1:0] mul_a           [N_MUL];
  logic signed    [ SAMPLE_W-1:0] mul_b           [N_MUL];
  logic                           mul_enable;
  logic signed    [PRODUCT_W-1:0] product_q       [N_MUL];
  cplx16_t        [          1:0] rot_value;

  fram_tag_t                      low_tag_q;
  logic                           low_parity_q;
  logic                           square_parity_q;
  fram_sym_info_t                 last_info_q;
  cplx16_t        [          1:0] low_q;
  logic                           wr_en_q;

  fram_tag_t                      square_tag_q;
  ant_vec_t                       square_vec_q;
  fram_flag_t                     abs_tag_q;
  peak_t          [  2*N_ANT-1:0] abs_q;
  fram_flag_t                     max_tag_q;
  peak_t          [          1:0] max_q;
  fram_flag_t                     sum_tag_q;
  logic           [    SUM_W-1:0] sum_q           [    4];
  peak_t                          peak_q;
  peak_t                          last_peak_q;
  fram_flag_t                     pair_tag_q;
  logic           [      SUM_W:0] pair_q          [    2];
  logic           [ ENERGY_W-1:0] energy_q;
  logic                           done_q;

  // Run the three-phase schedule
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PH_TAKE;
    end else begin
      case (phase_q)
        PH_TAKE:    phase_q <= PH_SQUARE;
        PH_SQUARE:  phase_q <= PH_ROT_LOW;
        PH_ROT_LOW: phase_q <= PH_TAKE;
        default:    phase_q <= PH_TAKE;
      endcase
    end
  end

  // Hold an arriving vector until the next take
  assign take_due = hold_valid_q && (phase_q == PH_TAKE);
  assign take = active && take_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_valid_q <= 1'b0;
    end else if (!active) begin
      hold_valid_q <= 1'b0;
    end else begin
      hold_valid_q <= ingress_fram_valid || (hold_valid_q && !take_due);
    end
  end

  always_ff @(posedge clk) begin
    if (ingress_fram_valid) begin
      hold_vec_q <= ingress_fram_vec;
    end
  end

  // Take the vector and the factor of its symbol
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_v_q <= 1'b0;
    end else if (!active) begin
      take_v_q <= 1'b0;
    end else if (phase_q == PH_TAKE) begin
      take_v_q <= take_due;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      take_vec_q <= hold_vec_q;
    end
  end

  // Sample the factor for each half of the rotation, one cycle ahead of its multiply
  always_ff @(posedge clk) begin
    if (take_v_q && (phase_q != PH_TAKE)) begin
      factor_q <= factor;
    end
  end

  // Select multiplier operands by phase
  assign rot_value[0] = (phase_q == PH_ROT_LOW) ? take_vec_q[0] : take_vec_q[2];
  assign rot_value[1] = (phase_q == PH_ROT_LOW) ? take_vec_q[1] : take_vec_q[3];

  always_comb begin
    if (phase_q == PH_SQUARE) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        mul_a[2*ant]   = square_vec_q[ant].re;
        mul_b[2*ant]   = square_vec_q[ant].re;
        mul_a[2*ant+1] = square_vec_q[ant].im;
        mul_b[2*ant+1] = square_vec_q[ant].im;
      end
    end else begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        mul_a[4*pair]   = rot_value[pair].re;
        mul_b[4*pair]   = factor_q.cos_value;
        mul_a[4*pair+1] = rot_value[pair].im;
        mul_b[4*pair+1] = factor_q.sin_value;
        mul_a[4*pair+2] = rot_value[pair].re;
        mul_b[4*pair+2] = factor_q.sin_value;
        mul_a[4*pair+3] = rot_value[pair].im;
        mul_b[4*pair+3] = factor_q.cos_value;
      end
    end
  end

  // Multiply a taken vector, or the squares of a window vector
  assign mul_enable = (phase_q == PH_SQUARE) ? square_tag_q.window : take_v_q;

  always_ff @(posedge clk) begin
    if (mul_enable) begin
      for (int unsigned mul = 0; mul < N_MUL; mul++) begin
        product_q[mul] <= mul_a[mul] * mul_b[mul];
      end
    end
  end

  // Sum the rotation of antennas 0 and 1, and drop the tag of a vector taken before a disable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_tag_q <= '0;
    end else if (!active) begin
      low_tag_q <= '0;
    end else if (phase_q == PH_TAKE) begin
      low_tag_q <= take_v_q ? tag_q : '0;
    end
  end

  // Carry the half of each vector with it and keep the symbol of the last window vector. A grid
  // restart can start the next window in the vector after it, which changes info_q before the
  // last write and the close.
  always_ff @(posedge clk) begin
    if ((phase_q == PH_TAKE) && take_v_q) begin
      low_parity_q <= info_q.parity;
    end
    if ((phase_q == PH_SQUARE) && low_tag_q.window) begin
      square_parity_q <= low_parity_q;
    end
    if ((phase_q == PH_SQUARE) && take_v_q && tag_q.window && tag_q.last) begin
      last_info_q <= info_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_TAKE) && take_v_q) begin
      for (int unsigned pair = 0; pair < 2; pair++) begin
        low_q[pair].re <= rnd_sat(SUM_W'(product_q[4*pair]) - SUM_W'(product_q[4*pair+1]));
        low_q[pair].im <= rnd_sat(SUM_W'(product_q[4*pair+2]) + SUM_W'(product_q[4*pair+3]));
      end
    end
  end

  // Write the window sample and keep it for the measurements
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_en_q <= 1'b0;
    end else begin
      wr_en_q <= active && (phase_q == PH_SQUARE) && low_tag_q.window;
    end
  end

  assign wr_en = wr_en_q;
  assign wr_parity = square_parity_q;
  assign wr_index = square_tag_q.index;
  assign wr_vec = square_vec_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_tag_q <= '0;
    end else if (!active) begin
      square_tag_q <= '0;
    end else if (phase_q == PH_SQUARE) begin
      square_tag_q <= low_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_SQUARE) && low_tag_q.window) begin
      square_vec_q[0] <= low_q[0];
      square_vec_q[1] <= low_q[1];
      square_vec_q[2].re <= rnd_sat(SUM_W'(product_q[0]) - SUM_W'(product_q[1]));
      square_vec_q[2].im <= rnd_sat(SUM_W'(product_q[2]) + SUM_W'(product_q[3]));
      square_vec_q[3].re <= rnd_sat(SUM_W'(product_q[4]) - SUM_W'(product_q[5]));
      square_vec_q[3].im <= rnd_sat(SUM_W'(product_q[6]) + SUM_W'(product_q[7]));
    end
  end

  // Take magnitudes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_tag_q <= '0;
    end else if (!active) begin
      abs_tag_q <= '0;
    end else if (phase_q == PH_ROT_LOW) begin
      abs_tag_q <= '{
          window: square_tag_q.window,
          first: square_tag_q.first,
          last: square_tag_q.last
      };
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_ROT_LOW) && square_tag_q.window) begin
      for (int unsigned ant = 0; ant < N_ANT; ant++) begin
        abs_q[2*ant]   <= magnitude(square_vec_q[ant].re);
        abs_q[2*ant+1] <= magnitude(square_vec_q[ant].im);
      end
    end
  end

  // Reduce the magnitudes to two
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      max_tag_q <= '0;
    end else if (!active) begin
      max_tag_q <= '0;
    end else if (phase_q == PH_TAKE) begin
      max_tag_q <= abs_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_TAKE) && abs_tag_q.window) begin
      max_q[0] <= larger(larger(abs_q[0], abs_q[1]), larger(abs_q[2], abs_q[3]));
      max_q[1] <= larger(larger(abs_q[4], abs_q[5]), larger(abs_q[6], abs_q[7]));
    end
  end

  // Keep the symbol peak
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_q <= '0;
    end else if (!active) begin
      peak_q <= '0;
    end else if ((phase_q == PH_SQUARE) && max_tag_q.window) begin
      peak_q <= larger(larger(max_q[0], max_q[1]), max_tag_q.first ? '0 : peak_q);
    end
  end

  // Hold the symbol peak for the close, because the next window can restart peak_q first
  always_ff @(posedge clk) begin
    if ((phase_q == PH_SQUARE) && max_tag_q.window && max_tag_q.last) begin
      last_peak_q <= larger(larger(max_q[0], max_q[1]), max_tag_q.first ? '0 : peak_q);
    end
  end

  // Add the squares in pairs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_tag_q <= '0;
    end else if (!active) begin
      sum_tag_q <= '0;
    end else if (phase_q == PH_ROT_LOW) begin
      sum_tag_q <= max_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_ROT_LOW) && max_tag_q.window) begin
      for (int unsigned sum = 0; sum < 4; sum++) begin
        sum_q[sum] <= SUM_W'($unsigned(product_q[2*sum])) + SUM_W'($unsigned(product_q[2*sum+1]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_tag_q <= '0;
    end else if (!active) begin
      pair_tag_q <= '0;
    end else if (phase_q == PH_TAKE) begin
      pair_tag_q <= sum_tag_q;
    end
  end

  always_ff @(posedge clk) begin
    if ((phase_q == PH_TAKE) && sum_tag_q.window) begin
      pair_q[0] <= (SUM_W + 1)'(sum_q[0]) + (SUM_W + 1)'(sum_q[1]);
      pair_q[1] <= (SUM_W + 1)'(sum_q[2]) + (SUM_W + 1)'(sum_q[3]);
    end
  end

  // Accumulate the symbol energy and close the symbol after its last sample
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      energy_q <= '0;
      done_q   <= 1'b0;
    end else if (!active) begin
      energy_q <= '0;
      done_q   <= 1'b0;
    end else begin
      done_q <= (phase_q == PH_SQUARE) && pair_tag_q.window && pair_tag_q.last;
      if ((phase_q == PH_SQUARE) && pair_tag_q.window) begin
        energy_q <= (pair_tag_q.first ? '0 : energy_q) + ENERGY_W'(pair_q[0]) +
            ENERGY_W'(pair_q[1]);
      end
    end
  end

  assign done_valid = done_q;
  assign done_parity = last_info_q.parity;
  assign done_rotation = last_info_q.rotation;
  assign done_meta = '{
          abs_slot: last_info_q.abs_slot,
          sym: last_info_q.sym,
          peak: last_peak_q,
          energy: energy_q
      };

endmodule
