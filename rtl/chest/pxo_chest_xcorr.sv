// Correlation of an occasion with the previous one

module pxo_chest_xcorr
  import pxo_pkg::*;
  import pxo_chest_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic corr_start,

    // Store rows of the correlation walk, current occasion first
    input logic                 row_valid,
    input logic                 row_prev,
    input logic    [  BANK_W:0] row_count,
    input logic    [BANK_W-1:0] row_low,
    input logic                 row_end,
    input ls_vec_t [N_BANK-1:0] rd_data,

    // Result
    output logic                     corr_done,
    output logic signed [CORR_W-1:0] corr_re,
    output logic signed [CORR_W-1:0] corr_im
);

  localparam int unsigned STEPS = N_BANK / 2;
  localparam int unsigned STEP_W = 3;
  localparam int unsigned PROD_W = 2 * LS_W;
  localparam int unsigned TERM_W = PROD_W + 1 - MEAS_SHIFT;
  localparam int unsigned SUM_W = TERM_W + 3;

  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [PROD_W:0] pair_t;
  typedef logic signed [TERM_W-1:0] term_t;
  typedef logic signed [SUM_W-1:0] sum_t;

  localparam pair_t PAIR_HALF = pair_t'(1) <<< (MEAS_SHIFT - 1);

  ls_vec_t     [N_BANK-1:0]                 cur_q;
  ls_vec_t     [N_BANK-1:0]                 prev_q;
  logic        [N_BANK-1:0]                 row_keep;
  logic        [N_BANK-1:0]                 keep_lanes_q;
  logic                                     end_q;
  logic                                     run_q;
  logic        [STEP_W-1:0]                 step_q;

  // Pipeline of one step, two REs of four antennas
  logic        [       2:0]                 valid_q;
  logic        [       3:0]                 last_q;
  logic        [       1:0]                 keep_q;
  prod_t       [       1:0][N_ANT-1:0][3:0] prod_q;
  term_t       [       1:0][N_ANT-1:0][1:0] term_q;
  sum_t        [       1:0]                 sum_q;
  logic signed [CORR_W-1:0]                 acc_re_q;
  logic signed [CORR_W-1:0]                 acc_im_q;

  // Mark the banks that hold the row's REs
  // A row starts in the bank of the base's low bits, so bank b holds its RE (b - low) mod 16.
  // The mask is formed as the row is taken, which keeps the compare out of the multiply stage.
  always_comb begin
    for (int unsigned b = 0; b < N_BANK; b++) begin
      logic [BANK_W-1:0] offset;
      offset = BANK_W'(b) - row_low;
      row_keep[b] = ({1'b0, offset} < row_count);
    end
  end

  // Take the two rows and run the eight steps
  always_ff @(posedge clk) begin
    if (row_valid && !row_prev) begin
      cur_q <= rd_data;
    end
    if (row_valid && row_prev) begin
      prev_q       <= rd_data;
      keep_lanes_q <= row_keep;
      end_q        <= row_end;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (clear) begin
      run_q  <= 1'b0;
      step_q <= '0;
    end else if (row_valid && row_prev) begin
      run_q  <= 1'b1;
      step_q <= '0;
    end else if (run_q) begin
      step_q <= step_q + 1'b1;
      if (step_q == STEP_W'(STEPS - 1)) begin
        run_q <= 1'b0;
      end
    end
  end

  // Multiply s by conj(s') for the step's two REs
  always_ff @(posedge clk) begin
    if (run_q) begin
      for (int unsigned r = 0; r < 2; r++) begin
        logic [BANK_W-1:0] index;
        index = {step_q, 1'b0} + BANK_W'(r);
        keep_q[r] <= keep_lanes_q[index];
        for (int unsigned a = 0; a < N_ANT; a++) begin
          prod_q[r][a][0] <= prod_t'(cur_q[index][a].re) * prod_t'(prev_q[index][a].re);
          prod_q[r][a][1] <= prod_t'(cur_q[index][a].im) * prod_t'(prev_q[index][a].im);
          prod_q[r][a][2] <= prod_t'(cur_q[index][a].im) * prod_t'(prev_q[index][a].re);
          prod_q[r][a][3] <= prod_t'(cur_q[index][a].re) * prod_t'(prev_q[index][a].im);
        end
      end
    end
  end

  // Form and round each term
  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      for (int unsigned r = 0; r < 2; r++) begin
        for (int unsigned a = 0; a < N_ANT; a++) begin
          pair_t real_part;
          pair_t imag_part;
          real_part = pair_t'(prod_q[r][a][0]) + pair_t'(prod_q[r][a][1]);
          imag_part = pair_t'(prod_q[r][a][2]) - pair_t'(prod_q[r][a][3]);
          term_q[r][a][0] <= keep_q[r] ? term_t'((real_part + PAIR_HALF) >>> MEAS_SHIFT) : term_t'(0);
          term_q[r][a][1] <= keep_q[r] ? term_t'((imag_part + PAIR_HALF) >>> MEAS_SHIFT) : term_t'(0);
        end
      end
    end
  end

  // Sum the eight terms of the step
  always_ff @(posedge clk) begin
    if (valid_q[1]) begin
      for (int unsigned c = 0; c < 2; c++) begin
        sum_t total;
        total = '0;
        for (int unsigned r = 0; r < 2; r++) begin
          for (int unsigned a = 0; a < N_ANT; a++) begin
            total = total + sum_t'(term_q[r][a][c]);
          end
        end
        sum_q[c] <= total;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      last_q  <= '0;
    end else if (clear) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[1:0], run_q};
      last_q  <= {last_q[2:0], run_q && end_q && (step_q == STEP_W'(STEPS - 1))};
    end
  end

  // Accumulate over the walk
  always_ff @(posedge clk) begin
    if (corr_start) begin
      acc_re_q <= '0;
      acc_im_q <= '0;
    end else if (valid_q[2]) begin
      acc_re_q <= acc_re_q + CORR_W'(sum_q[0]);
      acc_im_q <= acc_im_q + CORR_W'(sum_q[1]);
    end
  end

  assign corr_done = last_q[3];
  assign corr_re   = acc_re_q;
  assign corr_im   = acc_im_q;

endmodule
