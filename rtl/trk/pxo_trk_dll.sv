// Second-order delay loop, slips and drift

module pxo_trk_dll
  import pxo_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic        enable,
    input logic        restart,
    input logic [15:0] kp,
    input logic [15:0] ki,

    // Span report outside a search
    input logic span_valid,

    input logic                        apply_valid,
    input logic                        apply_timing_valid,
    input logic signed [DLL_ERR_W-1:0] apply_timing,

    input  logic fram_ctl_slip_done,
    output logic slip_advance,
    output logic slip_retard,

    output logic signed [DLL_W-1:0] tau,
    output logic signed [DLL_W-1:0] rate,
    output logic signed [     15:0] drift
);

  localparam int unsigned PROD_W = 17 + DLL_ERR_W;
  localparam int unsigned SUM_W = DLL_W + 4;
  localparam logic signed [SUM_W-1:0] STATE_MAX = {5'b00000, {(DLL_W - 1) {1'b1}}};
  localparam logic signed [SUM_W-1:0] STATE_MIN = -STATE_MAX;
  localparam logic signed [DLL_W-1:0] SLIP_HALF = 1 << 23;
  localparam logic signed [DLL_W-1:0] SLIP_ONE = 1 << 24;

  function automatic logic signed [DLL_W-1:0] sat_state(input logic signed [SUM_W-1:0] value);
    if (value > STATE_MAX) begin
      return DLL_W'(STATE_MAX);
    end else if (value < STATE_MIN) begin
      return DLL_W'(STATE_MIN);
    end
    return DLL_W'(value);
  endfunction

  logic signed [DLL_W-1:0] tau_q;
  logic signed [DLL_W-1:0] rate_q;

  // Stage 1 after the report: gain products
  logic                     prod_apply_q;
  logic signed [PROD_W-1:0] prod_kp_q;
  logic signed [PROD_W-1:0] prod_ki_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_apply_q <= 1'b0;
      prod_kp_q    <= '0;
      prod_ki_q    <= '0;
    end else if (clear) begin
      prod_apply_q <= 1'b0;
    end else begin
      prod_apply_q <= apply_valid && apply_timing_valid;
      if (apply_valid) begin
        prod_kp_q <= PROD_W'($signed({1'b0, kp})) * PROD_W'(apply_timing);
        prod_ki_q <= PROD_W'($signed({1'b0, ki})) * PROD_W'(apply_timing);
      end
    end
  end

  // Stages 2 to 4 follow every report: estimate, ramp, decision
  logic span_q;
  logic estimate_q;
  logic ramp_q;
  logic decide_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_q     <= 1'b0;
      estimate_q <= 1'b0;
      ramp_q     <= 1'b0;
      decide_q   <= 1'b0;
    end else if (clear || restart) begin
      span_q     <= 1'b0;
      estimate_q <= 1'b0;
      ramp_q     <= 1'b0;
      decide_q   <= 1'b0;
    end else begin
      span_q     <= span_valid && enable;
      estimate_q <= span_q;
      ramp_q     <= estimate_q;
      decide_q   <= ramp_q;
    end
  end

  // Waiting decision and the held request
  logic wait_advance_q;
  logic wait_retard_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tau_q          <= '0;
      rate_q         <= '0;
      wait_advance_q <= 1'b0;
      wait_retard_q  <= 1'b0;
      slip_advance   <= 1'b0;
      slip_retard    <= 1'b0;
    end else if (clear) begin
      tau_q          <= '0;
      rate_q         <= '0;
      wait_advance_q <= 1'b0;
      wait_retard_q  <= 1'b0;
      slip_advance   <= 1'b0;
      slip_retard    <= 1'b0;
    end else begin
      if (fram_ctl_slip_done) begin
        slip_advance <= 1'b0;
        slip_retard  <= 1'b0;
      end

      if (restart) begin
        tau_q          <= '0;
        rate_q         <= '0;
        wait_advance_q <= 1'b0;
        wait_retard_q  <= 1'b0;
      end else begin
        // Raise a waiting decision in the cycle after the report
        if (span_valid && enable && !slip_advance && !slip_retard) begin
          slip_advance   <= wait_advance_q;
          slip_retard    <= wait_retard_q;
          wait_advance_q <= 1'b0;
          wait_retard_q  <= 1'b0;
        end

        // Apply the estimate of the previous slot
        if (prod_apply_q && estimate_q) begin
          rate_q <= sat_state(SUM_W'(rate_q) + SUM_W'((prod_ki_q + PROD_W'(524288)) >>> 20));
          tau_q  <= sat_state(SUM_W'(tau_q) + SUM_W'((prod_kp_q + PROD_W'(128)) >>> 8));
        end

        // Ramp by the rate
        if (ramp_q) begin
          tau_q <= sat_state(SUM_W'(tau_q) + SUM_W'(rate_q));
        end

        // Decide a slip at half a sample
        if (decide_q && !wait_advance_q && !wait_retard_q) begin
          if (tau_q >= SLIP_HALF) begin
            wait_retard_q <= 1'b1;
            tau_q         <= tau_q - SLIP_ONE;
          end else if (tau_q < -SLIP_HALF) begin
            wait_advance_q <= 1'b1;
            tau_q          <= tau_q + SLIP_ONE;
          end
        end
      end
    end
  end

  // Drift of the window, opposite to the rate of the signal
  logic signed [DLL_W:0] drift_round;

  assign drift_round = ((DLL_W + 1)'(-rate_q) + (DLL_W + 1)'(128)) >>> 8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drift <= '0;
    end else if (clear) begin
      drift <= '0;
    end else begin
      drift <= enable ? trk_sat16(48'(drift_round)) : 16'sd0;
    end
  end

  assign tau  = tau_q;
  assign rate = rate_q;

endmodule
