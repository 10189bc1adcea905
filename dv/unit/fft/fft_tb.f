dv/unit/fft/pxo_fft_tb.sv
