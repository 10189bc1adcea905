rtl/fft/pxo_fft.sv
