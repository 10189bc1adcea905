rtl/top/pxo_fft_reb_chk.sv
rtl/top/pxo_top_bind.sv
