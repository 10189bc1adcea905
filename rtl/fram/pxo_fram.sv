// Framer

module pxo_fram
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

    output logic fram_ctl_slot_start,
    output logic fram_ctl_slip_done,

    output logic           fram_fft_valid,
    output fram_fft_beat_t fram_fft_beat,
    output fram_sym_meta_t fram_fft_meta
);

  assign fram_ctl_slot_start = 1'b0;
  assign fram_ctl_slip_done  = 1'b0;
  assign fram_fft_valid      = 1'b0;
  assign fram_fft_beat       = '0;
  assign fram_fft_meta       = '0;

endmodule
