// MMSE solver checker binding

bind pxo_mmse pxo_mmse_chk u_pxo_mmse_chk (.*);

bind pxo_mmse pxo_fifo_flow_chk u_side_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (norm_valid),
    .in_ready (side_in_ready),
    .out_valid(side_out_valid),
    .out_ready(ldl_valid[N_LAYER])
);

bind pxo_mmse pxo_fifo_flow_chk u_flag_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (bound_valid),
    .in_ready (flag_in_ready),
    .out_valid(flag_out_valid),
    .out_ready(post_in_valid)
);

bind pxo_mmse_ldl_col pxo_fifo_flow_chk u_fifo_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (fifo_in_ready),
    .out_valid(fifo_out_valid),
    .out_ready(fifo_pop)
);

bind pxo_mmse_wbuf pxo_mmse_wbuf_chk u_pxo_mmse_wbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .bank_write(bank_write),
    .bank_read (bank_read)
);
