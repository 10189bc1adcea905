// Equalizer checker binding

bind pxo_eq pxo_eq_chk u_pxo_eq_chk (.*);

bind pxo_eq_fifo pxo_eq_fifo_chk #(
    .DEPTH(DEPTH),
    .CNT_W(CNT_W)
) u_pxo_eq_fifo_chk (.*);
