rtl/fft/pxo_fft_chk.sv
rtl/fft/pxo_fft_account_chk.sv
rtl/fft/pxo_fft_run_delay_chk.sv
rtl/fft/pxo_fft_rotate_chk.sv
rtl/fft/pxo_fft_bind.sv
