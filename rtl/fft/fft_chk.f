rtl/fft/pxo_fft_chk.sv
rtl/fft/pxo_fft_bind.sv
