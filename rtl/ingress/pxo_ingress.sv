// Sample ingress

module pxo_ingress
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

    input  logic [N_ANT-1:0]                 s_axis_ant_tvalid,
    output logic [N_ANT-1:0]                 s_axis_ant_tready,
    input  logic [N_ANT-1:0][2*SAMPLE_W-1:0] s_axis_ant_tdata,

    output logic     ingress_fram_valid,
    output ant_vec_t ingress_fram_vec,

    output logic [N_ANT-1:0] ingress_ctl_drop,
    output logic             ingress_ctl_align_lost
);

  assign s_axis_ant_tready      = '0;
  assign ingress_fram_valid     = 1'b0;
  assign ingress_fram_vec       = '0;
  assign ingress_ctl_drop       = '0;
  assign ingress_ctl_align_lost = 1'b0;

endmodule
