// CP correlation of every span

module pxo_trk_cp
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      clear,
    input fft_size_e fft_size,

    input logic     vec_valid,
    input ant_vec_t vec,
    input vec_idx_t vec_idx,

    input logic            span_valid,
    input fram_sym_start_t span,

    output logic                          cp_meas_valid,
    output vec_idx_t                      cp_meas_start,
    output logic signed [   CP_SUM_W-1:0] cp_meas_re,
    output logic signed [   CP_SUM_W-1:0] cp_meas_im,
    output logic        [CP_ENERGY_W-1:0] cp_meas_energy
);

  localparam int unsigned VEC_W = N_ANT * 2 * SAMPLE_W;
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned HALF_ANT = N_ANT / 2;

  // Pair positions of the span
  logic     [3:0] fft_log2;
  vec_idx_t       fft_len;
  vec_idx_t       pairs;
  vec_idx_t       cp_len;

  assign fft_log2 = 4'd9 + 4'(fft_size);
  assign fft_len  = vec_idx_t'(1) << fft_log2;
  assign pairs    = fft_len >> 4;
  assign cp_len   = ((span.sym == '0) ? vec_idx_t'(11) : vec_idx_t'(9)) << (fft_log2 - 4'd7);

  logic     armed_q;
  vec_idx_t head_q;
  vec_idx_t start_q;
  vec_idx_t head_offset;
  vec_idx_t tail_offset;
  logic     is_head;
  logic     is_tail;
  logic     tail_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_q <= 1'b0;
      head_q  <= '0;
      start_q <= '0;
    end else if (clear) begin
      armed_q <= 1'b0;
    end else if (span_valid) begin
      armed_q <= 1'b1;
      head_q  <= span.start + cp_len - pairs - 1'b1;
      start_q <= span.start;
    end else if (tail_last) begin
      armed_q <= 1'b0;
    end
  end

  // Classify the arriving vector

  assign head_offset = vec_idx - head_q;
  assign tail_offset = head_offset - fft_len;
  assign is_head = armed_q && vec_valid && (head_offset < pairs);
  assign is_tail = armed_q && vec_valid && (tail_offset < pairs);
  assign tail_last = is_tail && (tail_offset == pairs - 1'b1);

  // Hold the cyclic-prefix samples until their partners arrive
  logic [VEC_W-1:0] ram_rdata;

  pxo_ram_sp #(
      .DEPTH(CP_PAIRS_MAX),
      .WIDTH(VEC_W)
  ) u_ram (
      .clk  (clk),
      .en   (is_head || is_tail),
      .we   (is_head),
      .addr (is_head ? head_offset[CP_PAIR_W-1:0] : tail_offset[CP_PAIR_W-1:0]),
      .wdata({vec}),
      .rdata(ram_rdata)
  );

  // Stage 1: partner read
  logic     read_valid_q;
  logic     read_first_q;
  logic     read_last_q;
  ant_vec_t read_x_q;
  vec_idx_t read_start_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= 1'b0;
      read_first_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else if (clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= is_tail;
      if (is_tail) begin
        read_first_q <= (tail_offset == '0);
        read_last_q  <= tail_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (is_tail) begin
      read_x_q     <= vec;
      read_start_q <= start_q;
    end
  end

  // Stage 2: the pair, held for both halves
  logic     pair_valid_q;
  logic     pair_first_q;
  logic     pair_last_q;
  ant_vec_t pair_x_q;
  ant_vec_t pair_y_q;
  vec_idx_t pair_start_q;
  logic     second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= 1'b0;
      pair_first_q <= 1'b0;
      pair_last_q  <= 1'b0;
      second_q     <= 1'b0;
    end else if (clear) begin
      pair_valid_q <= 1'b0;
      second_q     <= 1'b0;
    end else begin
      pair_valid_q <= read_valid_q;
      second_q     <= pair_valid_q;
      if (read_valid_q) begin
        pair_first_q <= read_first_q;
        pair_last_q  <= read_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_valid_q) begin
      pair_x_q     <= read_x_q;
      pair_y_q     <= ant_vec_t'(ram_rdata);
      pair_start_q <= read_start_q;
    end
  end

  // Stage 3: two antennas per cycle, 0 and 1 then 2 and 3
  logic                  op_valid_q;
  logic                  op_first_q;
  logic                  op_last_q;
  cplx16_t [HALF_ANT-1:0] op_x_q;
  cplx16_t [HALF_ANT-1:0] op_y_q;
  vec_idx_t              op_start_q;
  logic                  last_hold_q;
  logic                  op_take;

  assign op_take = pair_valid_q || second_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid_q  <= 1'b0;
      op_first_q  <= 1'b0;
      op_last_q   <= 1'b0;
      last_hold_q <= 1'b0;
    end else if (clear) begin
      op_valid_q  <= 1'b0;
      op_first_q  <= 1'b0;
      op_last_q   <= 1'b0;
      last_hold_q <= 1'b0;
    end else begin
      op_valid_q <= op_take;
      if (op_take) begin
        op_first_q <= pair_valid_q && pair_first_q;
        op_last_q  <= second_q && last_hold_q;
      end
      if (pair_valid_q) begin
        last_hold_q <= pair_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_take) begin
      for (int unsigned k = 0; k < HALF_ANT; k++) begin
        op_x_q[k] <= pair_x_q[second_q ? HALF_ANT + k : k];
        op_y_q[k] <= pair_y_q[second_q ? HALF_ANT + k : k];
      end
      op_start_q <= pair_start_q;
    end
  end

  // Stage 4: products
  logic                                  prod_valid_q;
  logic                                  prod_first_q;
  logic                                  prod_last_q;
  vec_idx_t                              prod_start_q;
  logic signed [PROD_W-1:0] prod_rr_q[HALF_ANT];
  logic signed [PROD_W-1:0] prod_ii_q[HALF_ANT];
  logic signed [PROD_W-1:0] prod_ir_q[HALF_ANT];
  logic signed [PROD_W-1:0] prod_ri_q[HALF_ANT];
  logic        [PROD_W-1:0] prod_xx_q[HALF_ANT];
  logic        [PROD_W-1:0] prod_yy_q[HALF_ANT];
  logic        [PROD_W-1:0] prod_xq_q[HALF_ANT];
  logic        [PROD_W-1:0] prod_yq_q[HALF_ANT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q  <= 1'b0;
    end else if (clear) begin
      prod_valid_q <= 1'b0;
      prod_first_q <= 1'b0;
      prod_last_q  <= 1'b0;
    end else begin
      prod_valid_q <= op_valid_q;
      if (op_valid_q) begin
        prod_first_q <= op_first_q;
        prod_last_q  <= op_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (op_valid_q) begin
      prod_start_q <= op_start_q;
      for (int unsigned k = 0; k < HALF_ANT; k++) begin
        prod_rr_q[k] <= op_x_q[k].re * op_y_q[k].re;
        prod_ii_q[k] <= op_x_q[k].im * op_y_q[k].im;
        prod_ir_q[k] <= op_x_q[k].im * op_y_q[k].re;
        prod_ri_q[k] <= op_x_q[k].re * op_y_q[k].im;
        prod_xx_q[k] <= $unsigned(PROD_W'(op_x_q[k].re) * PROD_W'(op_x_q[k].re));
        prod_xq_q[k] <= $unsigned(PROD_W'(op_x_q[k].im) * PROD_W'(op_x_q[k].im));
        prod_yy_q[k] <= $unsigned(PROD_W'(op_y_q[k].re) * PROD_W'(op_y_q[k].re));
        prod_yq_q[k] <= $unsigned(PROD_W'(op_y_q[k].im) * PROD_W'(op_y_q[k].im));
      end
    end
  end

  // Stage 5: sums per antenna
  localparam int unsigned PART_W = PROD_W + 1;

  logic                                   part_valid_q;
  logic                                   part_first_q;
  logic                                   part_last_q;
  vec_idx_t                               part_start_q;
  logic signed [PART_W-1:0] part_re_q[HALF_ANT];
  logic signed [PART_W-1:0] part_im_q[HALF_ANT];
  logic        [PART_W-1:0] part_ex_q[HALF_ANT];
  logic        [PART_W-1:0] part_ey_q[HALF_ANT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else if (clear) begin
      part_valid_q <= 1'b0;
      part_first_q <= 1'b0;
      part_last_q  <= 1'b0;
    end else begin
      part_valid_q <= prod_valid_q;
      if (prod_valid_q) begin
        part_first_q <= prod_first_q;
        part_last_q  <= prod_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (prod_valid_q) begin
      part_start_q <= prod_start_q;
      for (int unsigned k = 0; k < HALF_ANT; k++) begin
        part_re_q[k] <= PART_W'(prod_rr_q[k]) + PART_W'(prod_ii_q[k]);
        part_im_q[k] <= PART_W'(prod_ir_q[k]) - PART_W'(prod_ri_q[k]);
        part_ex_q[k] <= PART_W'(prod_xx_q[k]) + PART_W'(prod_xq_q[k]);
        part_ey_q[k] <= PART_W'(prod_yy_q[k]) + PART_W'(prod_yq_q[k]);
      end
    end
  end

  // Stage 6: sums of the two antennas
  localparam int unsigned STEP_W = PART_W + 2;

  logic                     step_valid_q;
  logic                     step_first_q;
  logic                     step_last_q;
  vec_idx_t                 step_start_q;
  logic signed [STEP_W-1:0] step_re_q;
  logic signed [STEP_W-1:0] step_im_q;
  logic        [STEP_W-1:0] step_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_last_q  <= 1'b0;
    end else if (clear) begin
      step_valid_q <= 1'b0;
      step_first_q <= 1'b0;
      step_last_q  <= 1'b0;
    end else begin
      step_valid_q <= part_valid_q;
      if (part_valid_q) begin
        step_first_q <= part_first_q;
        step_last_q  <= part_last_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (part_valid_q) begin
      step_start_q <= part_start_q;
      step_re_q <= STEP_W'(part_re_q[0]) + STEP_W'(part_re_q[1]);
      step_im_q <= STEP_W'(part_im_q[0]) + STEP_W'(part_im_q[1]);
      step_en_q <= (STEP_W'(part_ex_q[0]) + STEP_W'(part_ey_q[0]))
          + (STEP_W'(part_ex_q[1]) + STEP_W'(part_ey_q[1]));
    end
  end

  // Stage 7: accumulate over the pairs
  logic signed [   CP_SUM_W-1:0] acc_re_q;
  logic signed [   CP_SUM_W-1:0] acc_im_q;
  logic        [CP_ENERGY_W-1:0] acc_en_q;

  always_ff @(posedge clk) begin
    if (step_valid_q) begin
      acc_re_q <= step_first_q ? CP_SUM_W'(step_re_q) : acc_re_q + CP_SUM_W'(step_re_q);
      acc_im_q <= step_first_q ? CP_SUM_W'(step_im_q) : acc_im_q + CP_SUM_W'(step_im_q);
      acc_en_q <= step_first_q ? CP_ENERGY_W'(step_en_q) : acc_en_q + CP_ENERGY_W'(step_en_q);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_meas_valid <= 1'b0;
      cp_meas_start <= '0;
    end else if (clear) begin
      cp_meas_valid <= 1'b0;
    end else begin
      cp_meas_valid <= step_valid_q && step_last_q;
      if (step_valid_q && step_last_q) begin
        cp_meas_start <= step_start_q;
      end
    end
  end

  logic unused_span;

  assign unused_span = ^{span.abs_slot, span.slip_advance, span.slip_retard};

  assign cp_meas_re     = acc_re_q;
  assign cp_meas_im     = acc_im_q;
  assign cp_meas_energy = acc_en_q;

endmodule
