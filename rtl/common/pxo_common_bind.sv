// Common library checker binding

bind pxo_ram_sp pxo_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_pxo_ram_sp_chk (
    .clk (clk),
    .en  (en),
    .we  (we),
    .addr(addr)
);

bind pxo_rf_1r1w pxo_rf_1r1w_chk #(
    .DEPTH(DEPTH)
) u_pxo_rf_1r1w_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .we   (we),
    .waddr(waddr),
    .re   (re),
    .raddr(raddr)
);

bind pxo_fifo pxo_fifo_chk #(
    .DEPTH  (DEPTH),
    .WIDTH  (WIDTH),
    .FLOPS  (FLOPS),
    .MACROS (MACROS),
    .FORWARD(FORWARD)
) u_pxo_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .full     (full),
    .empty    (empty),
    .count    (count)
);

bind pxo_rst_sync pxo_rst_sync_chk #(
    .STAGES(STAGES)
) u_pxo_rst_sync_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .rst_sync_n(rst_sync_n)
);
