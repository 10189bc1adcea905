// Resource-element buffer checker binding

bind pxo_reb pxo_reb_chk u_pxo_reb_chk (.*);

// The checker holds the table's beats and done records to the page's flush rules
bind pxo_reb_own pxo_reb_own_chk u_pxo_reb_own_chk (
    .*,
    .wr_take  (wr_apply),
    .done_take(done_apply)
);

bind pxo_reb pxo_reb_account_chk u_pxo_reb_account_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .ctl_dp_clear      (ctl_dp_clear),
    .ctl_carrier_cfg   (ctl_carrier_cfg),
    .fft_reb_valid     (fft_reb_valid),
    .fft_reb_beat      (fft_reb_beat),
    .fft_reb_done_valid(fft_reb_done_valid),
    .fft_reb_done      (fft_reb_done),
    .reb_wr_valid      (wr_valid_q),
    .reb_wr_pos        (wr_pos_q),
    .reb_wr_ant        (wr_ant_q),
    .reb_wr_half_en    (wr_half_en_q),
    .reb_wr_addr       ({SC_W'(wr_addr_q[1]), SC_W'(wr_addr_q[0])}),
    .reb_done_valid    (done_valid_q),
    .reb_done_pos      (done_pos_q)
);
