// Angle of a complex value, CORDIC in vectoring mode

module pxo_trk_angle
  import pxo_pkg::*;
  import pxo_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input  logic                     start,
    input  logic signed [NORM_W-1:0] in_re,
    input  logic signed [NORM_W-1:0] in_im,
    output logic                     busy,

    output logic                      done,
    output logic signed [ANGLE_W-1:0] angle
);

  localparam int unsigned STEP_W = 4;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(32768);

  logic                       run_q;
  logic        [  STEP_W-1:0] step_q;
  logic signed [CORDIC_W-1:0] x_q;
  logic signed [CORDIC_W-1:0] y_q;
  logic        [ ANGLE_W-1:0] z_q;

  // Pre-rotate into the right half-plane
  logic signed [CORDIC_W-1:0] start_x;
  logic signed [CORDIC_W-1:0] start_y;

  assign start_x = CORDIC_W'(in_re) <<< 2;
  assign start_y = CORDIC_W'(in_im) <<< 2;

  // One rotation per cycle
  logic signed [CORDIC_W-1:0] x_shift;
  logic signed [CORDIC_W-1:0] y_shift;
  logic                       last_step;

  assign x_shift   = x_q >>> step_q;
  assign y_shift   = y_q >>> step_q;
  assign last_step = (step_q == STEP_W'(CORDIC_STEPS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q  <= 1'b0;
      step_q <= '0;
      x_q    <= '0;
      y_q    <= '0;
      z_q    <= '0;
      done   <= 1'b0;
      angle  <= '0;
    end else if (clear) begin
      run_q <= 1'b0;
      done  <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start && !run_q) begin
        run_q  <= 1'b1;
        step_q <= '0;
        x_q    <= (start_x < 0) ? -start_x : start_x;
        y_q    <= (start_x < 0) ? -start_y : start_y;
        z_q    <= (start_x < 0) ? HALF_TURN : '0;
      end else if (run_q) begin
        step_q <= step_q + 1'b1;
        if (y_q >= 0) begin
          x_q <= x_q + y_shift;
          y_q <= y_q - x_shift;
          z_q <= z_q + pxo_atan_step(step_q);
        end else begin
          x_q <= x_q - y_shift;
          y_q <= y_q + x_shift;
          z_q <= z_q - pxo_atan_step(step_q);
        end
        if (last_step) begin
          run_q <= 1'b0;
          done <= 1'b1;
          angle <= (y_q >= 0) ? $signed(
              z_q + pxo_atan_step(step_q)
          ) : $signed(
              z_q - pxo_atan_step(step_q)
          );
        end
      end
    end
  end

  assign busy = run_q;

endmodule
