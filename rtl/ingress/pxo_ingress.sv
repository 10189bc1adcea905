// Sample ingress

module pxo_ingress
  import pxo_pkg::*;
#(
    parameter int unsigned SKEW_DEPTH   = 16,
    parameter int unsigned BUFFER_DEPTH = 20,
    parameter int unsigned BLOCK_LOG2   = 10
) (
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input ingress_cfg_t ctl_ingress_cfg,

    input logic      trk_ingress_nco_valid,
    input nco_load_t trk_ingress_nco,
    input logic      trk_ingress_nco_own,

    input  logic [N_ANT-1:0]                 s_axis_ant_tvalid,
    output logic [N_ANT-1:0]                 s_axis_ant_tready,
    input  logic [N_ANT-1:0][2*SAMPLE_W-1:0] s_axis_ant_tdata,

    output logic     ingress_fram_valid,
    output ant_vec_t ingress_fram_vec,

    output logic [N_ANT-1:0] ingress_ctl_drop,
    output logic             ingress_ctl_align_lost
);

  logic     take_slot;
  logic     take_valid;
  ant_vec_t take_vec;
  logic     align_active;
  logic     align_active_q;

  // Skew buffers and alignment
  pxo_ingress_align #(
      .SKEW_DEPTH  (SKEW_DEPTH),
      .BUFFER_DEPTH(BUFFER_DEPTH)
  ) u_align (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .ctl_dp_enable         (ctl_dp_enable),
      .ctl_dp_clear          (ctl_dp_clear),
      .s_axis_ant_tvalid     (s_axis_ant_tvalid),
      .s_axis_ant_tready     (s_axis_ant_tready),
      .s_axis_ant_tdata      (s_axis_ant_tdata),
      .take_slot             (take_slot),
      .take_valid            (take_valid),
      .take_vec              (take_vec),
      .align_active          (align_active),
      .align_active_q        (align_active_q),
      .ingress_ctl_drop      (ingress_ctl_drop),
      .ingress_ctl_align_lost(ingress_ctl_align_lost)
  );

  // DC removal, gain and derotation
  pxo_ingress_dsp #(
      .BLOCK_LOG2(BLOCK_LOG2)
  ) u_dsp (
      .clk                  (clk),
      .rst_n                (rst_n),
      .active               (align_active_q),
      .dp_active            (align_active),
      .ctl_ingress_cfg      (ctl_ingress_cfg),
      .trk_ingress_nco_valid(trk_ingress_nco_valid),
      .trk_ingress_nco      (trk_ingress_nco),
      .trk_ingress_nco_own  (trk_ingress_nco_own),
      .take_slot            (take_slot),
      .take_valid           (take_valid),
      .take_vec             (take_vec),
      .ingress_fram_valid   (ingress_fram_valid),
      .ingress_fram_vec     (ingress_fram_vec)
  );

endmodule
