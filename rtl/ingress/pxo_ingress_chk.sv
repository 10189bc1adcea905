// Ingress checker

module pxo_ingress_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic ctl_dp_enable,
    input logic ctl_dp_clear,

    input logic [N_ANT-1:0] s_axis_ant_tready,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic [N_ANT-1:0] ingress_ctl_drop,
    input logic             ingress_ctl_align_lost
);

  localparam logic signed [SAMPLE_W-1:0] SAMPLE_MIN = -16'sd32768;

  logic most_negative;
  logic out_of_reset_q;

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
