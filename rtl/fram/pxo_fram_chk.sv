// Framer checker

module pxo_fram_chk
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_enable,
    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,
    input fram_cfg_t    ctl_fram_cfg,
    input logic         ctl_fram_slip_advance,
    input logic         ctl_fram_slip_retard,
    input abs_slot_t    ctl_fram_abs_slot,

    input logic     ingress_fram_valid,
    input ant_vec_t ingress_fram_vec,

    input logic fram_ctl_slot_start,
    input logic fram_ctl_slip_done,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta
);

endmodule
