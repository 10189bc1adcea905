// Ingress checker

module pxo_ingress_chk
  import pxo_pkg::*;
#(
    parameter int unsigned SKEW_DEPTH = 16,
    parameter int unsigned BLOCK_LOG2 = 10
) (
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input ingress_cfg_t ctl_ingress_cfg,

    input logic [N_ANT-1:0]                   s_axis_ant_tvalid,
    input logic [N_ANT-1:0]                   s_axis_ant_tready,
    input logic [N_ANT-1:0][2*SAMPLE_W-1:0] s_axis_ant_tdata,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic [N_ANT-1:0] ingress_ctl_drop,
    input logic             ingress_ctl_align_lost
);

endmodule
