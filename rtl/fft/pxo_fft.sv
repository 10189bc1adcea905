// Block floating-point FFT

module pxo_fft
  import pxo_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         ctl_dp_clear,
    input carrier_cfg_t ctl_carrier_cfg,

    input logic           fram_fft_valid,
    input fram_fft_beat_t fram_fft_beat,
    input fram_sym_meta_t fram_fft_meta,

    output logic          fft_reb_valid,
    output fft_reb_beat_t fft_reb_beat,
    output logic          fft_reb_done_valid,
    output fft_reb_done_t fft_reb_done
);

  assign fft_reb_valid      = 1'b0;
  assign fft_reb_beat       = '0;
  assign fft_reb_done_valid = 1'b0;
  assign fft_reb_done       = '0;

endmodule
