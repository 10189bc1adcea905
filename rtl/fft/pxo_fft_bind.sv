// FFT checker binding

bind pxo_fft pxo_fft_chk u_pxo_fft_chk (.*);
