// Ingress checker

module pxo_ingress_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_enable,
    input logic ctl_dp_clear,

    input logic      trk_ingress_nco_valid,
    input nco_load_t trk_ingress_nco,
    input logic      trk_ingress_nco_own,

    input logic [N_ANT-1:0] s_axis_ant_tready,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic [N_ANT-1:0] ingress_ctl_drop,
    input logic             ingress_ctl_align_lost
);

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = -16'sd32768;
  localparam int unsigned LOAD_LEAD = 64;
  localparam int unsigned LEAD_W = $clog2(LOAD_LEAD) + 1;

  logic                  most_negative;
  logic                  out_of_reset_q;

  vec_idx_t              out_idx_q;
  logic                  load_open_q;
  vec_idx_t              load_at_q;
  logic     [LEAD_W-1:0] load_age_q;
  logic                  load_leaves;
  logic                  unused_load_freq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset_q <= 1'b0;
    end else begin
      out_of_reset_q <= 1'b1;
    end
  end

  always_comb begin
    most_negative = 1'b0;
    for (int unsigned ant = 0; ant < N_ANT; ant++) begin
      most_negative |= (ingress_fram_vec[ant].re == SAMPLE_MIN);
      most_negative |= (ingress_fram_vec[ant].im == SAMPLE_MIN);
    end
  end

  // Number the vectors leaving since enable
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_idx_q <= '0;
    end else if (!ctl_dp_enable || ctl_dp_clear) begin
      out_idx_q <= '0;
    end else if (ingress_fram_valid) begin
      out_idx_q <= out_idx_q + 1'b1;
    end
  end

  assign unused_load_freq = ^trk_ingress_nco.freq;

  // Follow a tracking load until its vector leaves
  assign load_leaves = load_open_q && ingress_fram_valid && (out_idx_q == load_at_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_open_q <= 1'b0;
      load_at_q   <= '0;
      load_age_q  <= '0;
    end else if (!ctl_dp_enable || ctl_dp_clear) begin
      load_open_q <= 1'b0;
    end else if (trk_ingress_nco_valid) begin
      load_open_q <= 1'b1;
      load_at_q   <= trk_ingress_nco.at;
      load_age_q  <= LEAD_W'(1);
    end else begin
      if (load_leaves) begin
        load_open_q <= 1'b0;
      end
      if (load_age_q != LEAD_W'(LOAD_LEAD)) begin
        load_age_q <= load_age_q + 1'b1;
      end
    end
  end

  // Tracking loads come one at a time, while owned and 64 cycles ahead of their vector
  a_nco_load_owned :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      trk_ingress_nco_valid |-> trk_ingress_nco_own);
  a_nco_load_single :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !ctl_dp_enable || ctl_dp_clear)
      trk_ingress_nco_valid |-> !load_open_q);
  a_nco_load_early :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !ctl_dp_enable || ctl_dp_clear)
      load_leaves |-> (load_age_q == LEAD_W'(LOAD_LEAD)));
  a_nco_own_kept :
  assert property (@(posedge clk) disable iff (!out_of_reset_q || !ctl_dp_enable || ctl_dp_clear)
      load_open_q |-> trk_ingress_nco_own);

  // Ports are held back only while clearing
  a_ready_clear :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) ctl_dp_clear |-> (s_axis_ant_tready == '0));
  a_ready_run :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) !ctl_dp_clear |-> (s_axis_ant_tready == '1));
  a_ready_equal :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      (s_axis_ant_tready == '0) || (s_axis_ant_tready == '1));

  // Output at most one vector every three clocks
  a_out_spacing :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      ingress_fram_valid |=> !ingress_fram_valid ##1 !ingress_fram_valid);

  // No output and no error while disabled
  a_out_disabled :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) !ctl_dp_enable |=> !ingress_fram_valid);
  a_drop_disabled :
  assert property (@(posedge clk) disable iff (!out_of_reset_q)
      !ctl_dp_enable |=> (ingress_ctl_drop == '0) && !ingress_ctl_align_lost);

  // Saturated outputs stay symmetric
  a_out_symmetric :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) ingress_fram_valid |-> !most_negative);

  // Output values are known
  a_out_known :
  assert property (@(posedge clk) disable iff (!out_of_reset_q) ingress_fram_valid |-> !$isunknown(
      ingress_fram_vec
  ));

endmodule
