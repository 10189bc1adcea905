// Top-level checker binding

bind pxo_top pxo_fft_reb_chk u_pxo_fft_reb_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .ctl_dp_clear      (ctl_dp_clear),
    .ctl_carrier_cfg   (ctl_carrier_cfg),
    .fram_fft_valid    (fram_fft_valid),
    .fram_fft_beat     (fram_fft_beat),
    .fram_fft_meta     (fram_fft_meta),
    .fft_reb_valid     (fft_reb_valid),
    .fft_reb_beat      (fft_reb_beat),
    .fft_reb_done_valid(fft_reb_done_valid),
    .fft_reb_done      (fft_reb_done),
    .reb_wr_valid      (u_reb.wr_valid_q),
    .reb_wr_pos        (u_reb.wr_pos_q),
    .reb_wr_ant        (u_reb.wr_ant_q),
    .reb_wr_half_en    (u_reb.wr_half_en_q),
    .reb_wr_addr       ({SC_W'(u_reb.wr_addr_q[1]), SC_W'(u_reb.wr_addr_q[0])}),
    .reb_done_valid    (u_reb.done_valid_q),
    .reb_done_pos      (u_reb.done_pos_q)
);
