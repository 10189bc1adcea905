// Equalizer checker binding

bind pxo_eq pxo_eq_chk u_pxo_eq_chk (.*);

bind pxo_eq_walk pxo_eq_walk_chk u_pxo_eq_walk_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ctl_dp_clear     (ctl_dp_clear),
    .eq_abort         (eq_abort),
    .ctl_be_table     (ctl_be_table),
    .stats_walk_accept(stats_walk_accept),
    .walk_idle        (state_q == W_IDLE),
    .ptr_q            (ptr_q),
    .open_q           (open_q),
    .slot_start       (slot_start)
);

// FIFOs whose producers push on credit or on read return, without ready
bind pxo_eq_join pxo_fifo_flow_chk u_tok_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (issue_join_tok_valid),
    .in_ready (tok_in_ready),
    .out_valid(tok_valid),
    .out_ready(pop)
);

bind pxo_eq_join pxo_fifo_flow_chk u_y_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (reb_eq_rd_valid),
    .in_ready (y_in_ready),
    .out_valid(y_valid),
    .out_ready(data_pop)
);

bind pxo_eq_join pxo_fifo_flow_chk u_w_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (mmse_eq_rd_valid),
    .in_ready (w_in_ready),
    .out_valid(w_valid),
    .out_ready(data_pop)
);

bind pxo_eq_stats pxo_fifo_flow_chk u_stats_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (join_stats_end),
    .in_ready (stats_in_ready),
    .out_valid(stats_valid),
    .out_ready(accept)
);

bind pxo_eq_out pxo_fifo_flow_chk u_beat_flow_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (ctl_dp_clear),
    .in_valid (pack_out_push),
    .in_ready (fifo_in_ready),
    .out_valid(fifo_valid),
    .out_ready(fifo_pop)
);
