// FFT checker binding

bind pxo_fft pxo_fft_chk u_pxo_fft_chk (.*);

bind pxo_fft pxo_fft_account_chk u_pxo_fft_account_chk (.*);

bind pxo_fft_run_delay pxo_fft_run_delay_chk u_pxo_fft_run_delay_chk (.*);

bind pxo_fft_rotate pxo_fft_rotate_chk #(
    .WIDTH(WIDTH),
    .SUM_W(SUM_W)
) u_pxo_fft_rotate_chk (.*);
