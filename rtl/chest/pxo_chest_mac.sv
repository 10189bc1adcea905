// Filter taps, products and sums

module pxo_chest_mac
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Operation in the cycle of its store read and ROM lookup
    input logic    op_valid,
    input mac_op_t op,

    // Store and ROM data one cycle later
    input ls_vec_t [     N_BANK-1:0] rd_data,
    input logic    [      ROW_W-1:0] interp_row,
    // The noise weight in the top bits is used by the noise stage
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [NOISE_ROW_W-1:0] noise_row,
    /* verilator lint_on UNUSEDSIGNAL */

    // Sums over the even and odd taps
    output logic     res_valid,
    output mac_op_t  res_op,
    output acc_vec_t res_even,
    output acc_vec_t res_odd,
    output ls_vec_t  res_self,
    output logic     res_has_self
);

  localparam int unsigned PIPE = 6;

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef coef_t [NOISE_TAPS-1:0] noise_coefs_t;
  typedef coef_t [TAPS-1:0] interp_coefs_t;
  typedef logic signed [LS_W+COEF_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  logic    [      PIPE-1:0]                            valid_q;
  mac_op_t [      PIPE-1:0]                            op_q;
  logic    [      PIPE-1:1]                            has_self_q;
  ls_vec_t [      PIPE-1:1]                            self_q;

  coef_t   [NOISE_TAPS-1:0]                            noise_coef;
  coef_t   [NOISE_TAPS-1:0]                            noise_perm;
  coef_t   [      TAPS-1:0]                            interp_coef;
  coef_t   [      TAPS-1:0]                            interp_perm;

  ls_vec_t [      TAPS-1:0]                            tap_q;
  coef_t   [      TAPS-1:0]                            coef_q;
  prod_t   [      TAPS-1:0][N_ANT-1:0][      1:0]      prod_q;
  acc_t    [           3:0][      1:0][N_ANT-1:0][1:0] sum4_q;
  acc_t    [           1:0][      1:0][N_ANT-1:0][1:0] sum2_q;
  acc_t    [           1:0][N_ANT-1:0][      1:0]      sum1_q;

  // Reverse the first length coefficients of a row
  function automatic coef_t [NOISE_TAPS-1:0] reverse_row(input coef_t [NOISE_TAPS-1:0] row,
                                                         input logic [5:0] length);
    coef_t [NOISE_TAPS-1:0] out;
    out = '0;
    for (int unsigned n = 4; n <= NOISE_TAPS; n += 2) begin
      if (length == 6'(n)) begin
        for (int unsigned i = 0; i < n; i++) begin
          out[i] = row[n-1-i];
        end
      end
    end
    return out;
  endfunction

  // Pipeline valid and operation
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else if (clear) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[PIPE-2:0], op_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid) begin
      op_q[0] <= op;
    end
    for (int unsigned stage = 1; stage < PIPE; stage++) begin
      if (valid_q[stage-1]) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
    for (int unsigned stage = 2; stage < PIPE; stage++) begin
      if (valid_q[stage-1]) begin
        has_self_q[stage] <= has_self_q[stage-1];
        self_q[stage] <= self_q[stage-1];
      end
    end
  end

  // Order the coefficients of the row
  assign noise_coef  = noise_coefs_t'(noise_row[NOISE_TAPS*COEF_W-1:0]);
  assign interp_coef = interp_coefs_t'(interp_row);
  assign noise_perm  = op_q[0].reverse ? reverse_row(noise_coef, op_q[0].length) : noise_coef;

  always_comb begin
    coef_t [NOISE_TAPS-1:0] wide;
    wide = '0;
    wide[TAPS-1:0] = interp_coef;
    wide = reverse_row(wide, op_q[0].length);
    interp_perm = op_q[0].reverse ? wide[TAPS-1:0] : interp_coef;
  end

  // Rotate the banks into tap order and pick the coefficients
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      logic [BANK_W-1:0] low;
      logic [BANK_W-1:0] local_self;
      low = op_q[0].base[BANK_W-1:0];
      for (int unsigned i = 0; i < TAPS; i++) begin
        tap_q[i] <= rd_data[low+BANK_W'(i)];
        if (op_q[0].noise) begin
          coef_q[i] <= op_q[0].part ? noise_perm[TAPS+i] : noise_perm[i];
        end else begin
          coef_q[i] <= interp_perm[i];
        end
      end
      local_self = op_q[0].self_tap[BANK_W-1:0];
      has_self_q[1] <= op_q[0].noise && (op_q[0].self_tap[4] == op_q[0].part);
      self_q[1] <= rd_data[low+local_self];
    end
  end

  // Multiply every tap of every antenna
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned i = 0; i < TAPS; i++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          prod_q[i][a][0] <= prod_t'(tap_q[i][a].re) * prod_t'(coef_q[i]);
          prod_q[i][a][1] <= prod_t'(tap_q[i][a].im) * prod_t'(coef_q[i]);
        end
      end
    end
  end

  // Sum the even and the odd taps in three levels
  always_ff @(posedge clk) begin
    if (valid_q[2]) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            for (int unsigned j = 0; j < 4; j++) begin
              sum4_q[j][parity][a][c] <= acc_t'(prod_q[4*j+parity][a][c]) +
                  acc_t'(prod_q[4*j+2+parity][a][c]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            for (int unsigned j = 0; j < 2; j++) begin
              sum2_q[j][parity][a][c] <= sum4_q[2*j][parity][a][c] + sum4_q[2*j+1][parity][a][c];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[4]) begin
      for (int unsigned parity = 0; parity < 2; parity++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          for (int unsigned c = 0; c < 2; c++) begin
            sum1_q[parity][a][c] <= sum2_q[0][parity][a][c] + sum2_q[1][parity][a][c];
          end
        end
      end
    end
  end

  assign res_valid = valid_q[PIPE-1];
  assign res_op = op_q[PIPE-1];
  assign res_has_self = has_self_q[PIPE-1];
  assign res_self = self_q[PIPE-1];

  always_comb begin
    for (int unsigned a = 0; a < N_ANT; a++) begin
      res_even[a].re = sum1_q[0][a][0];
      res_even[a].im = sum1_q[0][a][1];
      res_odd[a].re  = sum1_q[1][a][0];
      res_odd[a].im  = sum1_q[1][a][1];
    end
  end

endmodule
