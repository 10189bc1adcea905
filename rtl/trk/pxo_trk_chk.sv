// Tracking checker

module pxo_trk_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic            ctl_dp_enable,
    input logic            ctl_dp_clear,
    // Only the FFT size is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input carrier_cfg_t    ctl_carrier_cfg,
    input fram_sym_start_t fram_trk_sym,
    input nco_load_t       trk_ingress_nco,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic ingress_fram_valid,
    input logic fram_trk_sym_valid,
    input logic fram_ctl_slip_done,
    input logic srch_pss_run,
    input logic srch_trk_hold,
    input logic trk_ingress_nco_valid,
    input logic trk_ingress_nco_own,
    input logic trk_fram_slip_advance,
    input logic trk_fram_slip_retard,
    input logic trk_ctl_dll_on,

    // Only the symbol of a grid load is checked here.
    /* verilator lint_off UNUSEDSIGNAL */
    input grid_load_t srch_trk_regrid,
    input grid_load_t trk_fram_grid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic       srch_trk_regrid_valid,
    input logic       trk_fram_grid_valid
);

  localparam vec_idx_t LOAD_LEAD = 22;
  localparam vec_idx_t HALF_RANGE = 32'h8000_0000;
  localparam logic [SYM_W-1:0] LAST_SYM = SYM_W'(N_SYM - 1);

  logic active;

  assign active = ctl_dp_enable && !ctl_dp_clear;

  // Count the vectors as the ingress numbers them
  vec_idx_t count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (!active) begin
      count_q <= '0;
    end else if (ingress_fram_valid) begin
      count_q <= count_q + 1'b1;
    end
  end

  // Follow the open load and the last span
  logic                 load_open_q;
  vec_idx_t             load_at_q;
  logic                 span_seen_q;
  vec_idx_t             span_start_q;
  logic     [SYM_W-1:0] span_sym_q;
  logic                 span_advance_q;
  logic                 span_retard_q;
  logic                 run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q    <= 1'b0;
      load_at_q      <= '0;
      span_seen_q    <= 1'b0;
      span_start_q   <= '0;
      span_sym_q     <= '0;
      span_advance_q <= 1'b0;
      span_retard_q  <= 1'b0;
      run_q          <= 1'b0;
    end else if (!active) begin
      load_open_q <= 1'b0;
      span_seen_q <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      run_q <= srch_pss_run;
      if (trk_ingress_nco_valid) begin
        load_open_q <= 1'b1;
        load_at_q   <= trk_ingress_nco.at;
      end else if (ingress_fram_valid && (count_q == load_at_q)) begin
        load_open_q <= 1'b0;
      end
      if (fram_trk_sym_valid) begin
        span_seen_q    <= 1'b1;
        span_start_q   <= fram_trk_sym.start;
        span_sym_q     <= fram_trk_sym.sym;
        span_advance_q <= fram_trk_sym.slip_advance;
        span_retard_q  <= fram_trk_sym.slip_retard;
      end
    end
  end

  // First vector of the span after the last reported one
  logic     [3:0] fft_log2;
  vec_idx_t       next_start;
  vec_idx_t       load_lead;

  assign fft_log2 = 4'd9 + 4'(ctl_carrier_cfg.fft_size);
  assign next_start = span_start_q + (vec_idx_t'(1) << fft_log2) +
      (((span_sym_q == '0) ? vec_idx_t'(11) : vec_idx_t'(9)) << (fft_log2 - 4'd7)) +
      vec_idx_t'(span_retard_q) - vec_idx_t'(span_advance_q);
  assign load_lead = trk_ingress_nco.at - count_q;

  // Slip requests
  logic slip;

  assign slip = trk_fram_slip_advance || trk_fram_slip_retard;

  // Single-expression forms of the grid load rule for the proof flow

  // Every grid load from the search and to the framer names one of the 14 symbols
  f_regrid_sym :
  assert property (@(posedge clk)
      !rst_n || !srch_trk_regrid_valid || (srch_trk_regrid.sym <= LAST_SYM));
  f_grid_sym :
  assert property (@(posedge clk)
      !rst_n || !trk_fram_grid_valid || (trk_fram_grid.sym <= LAST_SYM));

  // Concurrent forms, which the proof flow does not read
`ifndef FORMAL

  a_regrid_sym :
  assert property (@(posedge clk) disable iff (!rst_n)
      srch_trk_regrid_valid |-> (srch_trk_regrid.sym <= LAST_SYM));
  a_grid_sym :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_fram_grid_valid |-> (trk_fram_grid.sym <= LAST_SYM));

  a_slip_one_direction :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(trk_fram_slip_advance && trk_fram_slip_retard));

  a_slip_after_report :
  assert property (@(posedge clk) disable iff (!rst_n || !active) $rose(
      slip
  ) |-> $past(
      fram_trk_sym_valid
  ));

  a_slip_held :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      slip && !fram_ctl_slip_done |=> $stable(
      {trk_fram_slip_advance, trk_fram_slip_retard}
  ));

  a_slip_owned :
  assert property (@(posedge clk) disable iff (!rst_n) slip |-> trk_ctl_dll_on);

  // NCO loads
  a_load_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      trk_ingress_nco_valid |-> trk_ingress_nco_own);

  a_load_ahead :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      trk_ingress_nco_valid |-> (load_lead >= LOAD_LEAD) && (load_lead < HALF_RANGE));

  a_load_one_open :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      trk_ingress_nco_valid |-> !load_open_q);

  a_load_after_next :
  assert property (@(posedge clk) disable iff (!rst_n || !active)
      trk_ingress_nco_valid && !srch_trk_hold && !srch_pss_run && !run_q |-> span_seen_q &&
      (trk_ingress_nco.at == next_start));

  a_own_kept :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      trk_ingress_nco_own
  ) |-> $past(
      !active
  ));

`endif

endmodule
