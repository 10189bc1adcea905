rtl/fft/pxo_fft_pkg.sv
rtl/fft/pxo_fft_twiddle_rom.sv
rtl/fft/pxo_fft_twiddle.sv
rtl/fft/pxo_fft_rotate.sv
rtl/fft/pxo_fft_delay.sv
rtl/fft/pxo_fft_run_delay.sv
rtl/fft/pxo_fft_stage.sv
rtl/fft/pxo_fft_norm.sv
rtl/fft/pxo_fft_out.sv
rtl/fft/pxo_fft.sv
