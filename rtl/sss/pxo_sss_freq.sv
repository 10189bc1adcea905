// Fractional frequency offset of the search

module pxo_sss_freq
  import pxo_pkg::*;
  import pxo_sss_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic srch_clear,
    input logic ctl_ssb_half,

    input logic   proc_freq_start,
    input logic   proc_freq_restart_z,
    input logic   proc_freq_restart_v,
    input sss_x_t proc_freq_x,
    input sss_z_t proc_freq_v,

    output logic               freq_proc_done,
    output logic signed [15:0] freq_proc_frac
);

  typedef enum logic [2:0] {
    F_IDLE,
    F_LOAD,
    F_ROTATE,
    F_VECTOR,
    F_BRANCH,
    F_SCALE
  } freq_state_e;

  localparam logic signed [15:0] TURN_HZ = 16'sd14015;

  // Phase steps of a 15 kHz NCO shift over two symbols and over one, in 2^-16 turn
  localparam logic [15:0] HALF_TWO_SYMBOLS = 16'd4608;
  localparam logic [15:0] HALF_ONE_SYMBOL = 16'd35072;

  freq_state_e state_q;
  logic        second_q;

  // Saturating sums over the bursts
  localparam logic signed [Z_W:0] Z_MAX = $signed((Z_W + 1)'((64'd1 << (Z_W - 1)) - 1));

  function automatic logic signed [Z_W-1:0] z_sat(input logic signed [Z_W:0] value);
    if (value > Z_MAX) begin
      return Z_W'(Z_MAX);
    end
    if (value < -Z_MAX) begin
      return Z_W'(-Z_MAX);
    end
    return Z_W'(value);
  endfunction

  sss_z_t z_q;
  sss_z_t v_q;
  sss_z_t z_next;
  sss_z_t v_next;

  assign z_next.re = proc_freq_restart_z ? Z_W'(proc_freq_x.re) : z_sat(
      (Z_W + 1)'(z_q.re) + (Z_W + 1)'(proc_freq_x.re)
  );
  assign z_next.im = proc_freq_restart_z ? Z_W'(proc_freq_x.im) : z_sat(
      (Z_W + 1)'(z_q.im) + (Z_W + 1)'(proc_freq_x.im)
  );
  assign v_next.re = proc_freq_restart_v ? proc_freq_v.re : z_sat(
      (Z_W + 1)'(v_q.re) + (Z_W + 1)'(proc_freq_v.re)
  );
  assign v_next.im = proc_freq_restart_v ? proc_freq_v.im : z_sat(
      (Z_W + 1)'(v_q.im) + (Z_W + 1)'(proc_freq_v.im)
  );

  // Angles of atan(2^-i) in 2^-16 turn
  logic [        3:0] step_q;
  logic [ANGLE_W-1:0] atan_step;

  assign atan_step = pxo_atan_step(step_q);

  // Vectoring CORDIC, first on Z, then on V
  logic signed [CORDIC_W-1:0] cx_q;
  logic signed [CORDIC_W-1:0] cy_q;
  logic        [ ANGLE_W-1:0] theta_q;
  logic        [ ANGLE_W-1:0] phi_q;
  logic signed [ ANGLE_W-1:0] error;
  logic signed [         1:0] branch_q;
  logic signed [ANGLE_W+14:0] cfo_product;

  logic        [ ANGLE_W-1:0] psi;

  assign psi = theta_q + (ctl_ssb_half ? HALF_ONE_SYMBOL : '0);
  assign error = $signed(psi - {phi_q[ANGLE_W-1], phi_q[ANGLE_W-1:1]});
  assign cfo_product = (ANGLE_W + 15)'($signed(phi_q)) * $signed((ANGLE_W + 15)'(HZ_PER_TURN));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q        <= F_IDLE;
      second_q       <= 1'b0;
      freq_proc_done <= 1'b0;
      freq_proc_frac <= '0;
    end else if (srch_clear) begin
      state_q        <= F_IDLE;
      second_q       <= 1'b0;
      freq_proc_done <= 1'b0;
      freq_proc_frac <= '0;
    end else begin
      freq_proc_done <= 1'b0;
      case (state_q)
        F_IDLE: begin
          if (proc_freq_start) begin
            state_q  <= F_LOAD;
            second_q <= 1'b0;
          end
        end
        F_LOAD:   state_q <= F_ROTATE;
        F_ROTATE: begin
          if (step_q == 4'(CORDIC_STEPS - 1)) begin
            state_q <= second_q ? F_BRANCH : F_VECTOR;
          end
        end
        F_VECTOR: begin
          state_q  <= F_ROTATE;
          second_q <= 1'b1;
        end
        F_BRANCH: state_q <= F_SCALE;
        F_SCALE: begin
          state_q <= F_IDLE;
          freq_proc_done <= 1'b1;
          freq_proc_frac <= 16'((cfo_product + (ANGLE_W + 15)'(1 << 15)) >>> 16)
              + 16'(branch_q) * TURN_HZ;
        end
        default:  state_q <= F_IDLE;
      endcase
    end
  end

  // Load a vector into the CORDIC, folding it to the right half plane
  function automatic logic [2*CORDIC_W+ANGLE_W-1:0] cordic_load(input sss_z_t value);
    if (value.re < 0) begin
      return {-CORDIC_W'(value.re), -CORDIC_W'(value.im), 16'h8000};
    end
    return {CORDIC_W'(value.re), CORDIC_W'(value.im), 16'h0000};
  endfunction

  always_ff @(posedge clk) begin
    if ((state_q == F_IDLE) && proc_freq_start) begin
      z_q <= z_next;
      v_q <= v_next;
    end
    if (state_q == F_LOAD) begin
      step_q <= '0;
      {cx_q, cy_q, theta_q} <= cordic_load(z_q);
    end
    if (state_q == F_VECTOR) begin
      phi_q <= theta_q + (ctl_ssb_half ? HALF_TWO_SYMBOLS : '0);
      step_q <= '0;
      {cx_q, cy_q, theta_q} <= cordic_load(v_q);
    end
    if (state_q == F_ROTATE) begin
      step_q <= step_q + 1'b1;
      if (cy_q >= 0) begin
        cx_q    <= cx_q + (cy_q >>> step_q);
        cy_q    <= cy_q - (cx_q >>> step_q);
        theta_q <= theta_q + atan_step;
      end else begin
        cx_q    <= cx_q - (cy_q >>> step_q);
        cy_q    <= cy_q + (cx_q >>> step_q);
        theta_q <= theta_q - atan_step;
      end
    end

    // Keep the two-symbol branch when the one-symbol angle agrees within a quarter turn
    if (state_q == F_BRANCH) begin
      if ((error <= -16'sd16384) || (error >= 16'sd16384)) begin
        branch_q <= phi_q[ANGLE_W-1] ? 2'sd1 : -2'sd1;
      end else begin
        branch_q <= 2'sd0;
      end
    end
  end

endmodule
