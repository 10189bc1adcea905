// MMSE solver checker binding

bind pxo_mmse pxo_mmse_chk u_pxo_mmse_chk (.*);

bind pxo_mmse_fifo pxo_mmse_fifo_chk #(
    .DEPTH(DEPTH)
) u_pxo_mmse_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear  (clear),
    .push   (push),
    .pop    (pop),
    .count_q(count_q)
);

bind pxo_mmse_wbuf pxo_mmse_wbuf_chk u_pxo_mmse_wbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_write(bank_write),
    .bank_read (bank_read)
);
