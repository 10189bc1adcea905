// DMRS Gold sequence generator with jump

module pxo_dmrs_gold (
    input logic clk,
    input logic rst_n,

    input logic clear,

    // Jump to bit n0 of two sequences
    input  logic        jump_start,
    input  logic [30:0] jump_cinit_a,
    input  logic [30:0] jump_cinit_b,
    input  logic [15:0] jump_count,
    output logic        jump_done,

    // Step to the next RB, 12 bits for type 1 and 8 for type 2
    input  logic        step,
    input  logic        step_wide,
    output logic [11:0] gold_bits_a,
    output logic [11:0] gold_bits_b
);

  localparam int unsigned LFSR_W = 31;
  localparam int unsigned JUMP_STEPS = 16;
  localparam int unsigned WIDE_STEP = 12;
  localparam int unsigned NARROW_STEP = 8;

  // Row i of a matrix gives the state bits that feed bit i of the next state
  typedef logic [LFSR_W-1:0] lfsr_t;
  typedef lfsr_t [LFSR_W-1:0] matrix_t;

  localparam lfsr_t TAPS_X1 = 31'h0000_0009;
  localparam lfsr_t TAPS_X2 = 31'h0000_000F;

  typedef enum logic [1:0] {
    JS_IDLE,
    JS_FIRST,
    JS_SECOND
  } jump_state_e;

  // One step of x(n+31) = sum of the tapped bits of x(n..n+30)
  function automatic matrix_t step_matrix(input lfsr_t taps);
    matrix_t m;
    m = '0;
    for (int unsigned i = 0; i < LFSR_W - 1; i++) begin
      m[i] = lfsr_t'(1) << (i + 1);
    end
    m[LFSR_W-1] = taps;
    return m;
  endfunction

  // Product over GF(2), row i of a x b is the sum of the rows of b that row i of a selects
  function automatic matrix_t mat_mul(input matrix_t a, input matrix_t b);
    matrix_t p;
    p = '0;
    for (int unsigned i = 0; i < LFSR_W; i++) begin
      for (int unsigned k = 0; k < LFSR_W; k++) begin
        if (a[i][k]) begin
          p[i] = p[i] ^ b[k];
        end
      end
    end
    return p;
  endfunction

  // Step matrix raised to a power
  function automatic matrix_t mat_pow(input lfsr_t taps, input int unsigned count);
    matrix_t result;
    matrix_t base;
    int unsigned rest;
    for (int unsigned i = 0; i < LFSR_W; i++) begin
      result[i] = lfsr_t'(1) << i;
    end
    base = step_matrix(taps);
    rest = count;
    for (int unsigned k = 0; k < 32; k++) begin
      if (rest[k]) begin
        result = mat_mul(base, result);
      end
      if ((rest >> k) > 1) begin
        base = mat_mul(base, base);
      end
    end
    return result;
  endfunction

  // Matrix times state
  function automatic lfsr_t mat_vec(input matrix_t m, input lfsr_t v);
    lfsr_t r;
    for (int unsigned i = 0; i < LFSR_W; i++) begin
      r[i] = ^(m[i] & v);
    end
    return r;
  endfunction

  localparam matrix_t X1_WIDE = mat_pow(TAPS_X1, WIDE_STEP);
  localparam matrix_t X1_NARROW = mat_pow(TAPS_X1, NARROW_STEP);
  localparam matrix_t X2_WIDE = mat_pow(TAPS_X2, WIDE_STEP);
  localparam matrix_t X2_NARROW = mat_pow(TAPS_X2, NARROW_STEP);

  lfsr_t x1_q;
  lfsr_t x2a_q;
  lfsr_t x2b_q;
  lfsr_t x2_jump_in;
  lfsr_t x1_jumped;
  lfsr_t x2_jumped;
  jump_state_e jump_state_q;
  logic [3:0] jump_bit_q;
  logic [15:0] jump_count_q;
  logic jump_done_q;

  // Apply the jump of bit jump_bit_q
  assign x2_jump_in = (jump_state_q == JS_SECOND) ? x2b_q : x2a_q;

  lfsr_t [JUMP_STEPS-1:0] x1_pow;
  lfsr_t [JUMP_STEPS-1:0] x2_pow;

  for (genvar k = 0; k < JUMP_STEPS; k++) begin : g_jump
    localparam matrix_t X1_POW = mat_pow(TAPS_X1, 1 << k);
    localparam matrix_t X2_POW = mat_pow(TAPS_X2, 1 << k);
    assign x1_pow[k] = mat_vec(X1_POW, x1_q);
    assign x2_pow[k] = mat_vec(X2_POW, x2_jump_in);
  end

  assign x1_jumped = x1_pow[jump_bit_q];
  assign x2_jumped = x2_pow[jump_bit_q];

  // Sequence the jump, first x1 with sequence a, then sequence b
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      jump_state_q <= JS_IDLE;
      jump_bit_q   <= '0;
      jump_count_q <= '0;
      jump_done_q  <= 1'b0;
    end else if (clear) begin
      jump_state_q <= JS_IDLE;
      jump_bit_q   <= '0;
      jump_count_q <= '0;
      jump_done_q  <= 1'b0;
    end else if (jump_start) begin
      jump_state_q <= JS_FIRST;
      jump_bit_q   <= '0;
      jump_count_q <= jump_count;
      jump_done_q  <= 1'b0;
    end else if (jump_state_q != JS_IDLE) begin
      jump_bit_q <= jump_bit_q + 1'b1;
      if (jump_bit_q == 4'(JUMP_STEPS - 1)) begin
        if (jump_state_q == JS_FIRST) begin
          jump_state_q <= JS_SECOND;
        end else begin
          jump_state_q <= JS_IDLE;
          jump_done_q  <= 1'b1;
        end
      end
    end
  end

  // Update the three states
  always_ff @(posedge clk) begin
    if (jump_start) begin
      x1_q  <= lfsr_t'(1);
      x2a_q <= jump_cinit_a;
      x2b_q <= jump_cinit_b;
    end else if (jump_state_q == JS_FIRST) begin
      if (jump_count_q[jump_bit_q]) begin
        x1_q  <= x1_jumped;
        x2a_q <= x2_jumped;
      end
    end else if (jump_state_q == JS_SECOND) begin
      if (jump_count_q[jump_bit_q]) begin
        x2b_q <= x2_jumped;
      end
    end else if (step) begin
      x1_q  <= mat_vec(step_wide ? X1_WIDE : X1_NARROW, x1_q);
      x2a_q <= mat_vec(step_wide ? X2_WIDE : X2_NARROW, x2a_q);
      x2b_q <= mat_vec(step_wide ? X2_WIDE : X2_NARROW, x2b_q);
    end
  end

  assign jump_done   = jump_done_q;
  assign gold_bits_a = x1_q[11:0] ^ x2a_q[11:0];
  assign gold_bits_b = x1_q[11:0] ^ x2b_q[11:0];

endmodule
