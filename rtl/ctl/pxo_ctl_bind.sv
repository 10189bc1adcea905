// Control unit checker binding

bind pxo_ctl pxo_ctl_chk u_pxo_ctl_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .psel                 (psel),
    .penable              (penable),
    .pready               (pready),
    .m_axi_awvalid        (m_axi_awvalid),
    .m_axi_awready        (m_axi_awready),
    .m_axi_awaddr         (m_axi_awaddr),
    .m_axi_wvalid         (m_axi_wvalid),
    .m_axi_wready         (m_axi_wready),
    .m_axi_wdata          (m_axi_wdata),
    .m_axi_wlast          (m_axi_wlast),
    .m_axi_bvalid         (m_axi_bvalid),
    .m_axi_bready         (m_axi_bready),
    .ctl_dp_clear         (ctl_dp_clear),
    .ctl_eq_abort         (ctl_eq_abort),
    .eq_ctl_abort_done    (eq_ctl_abort_done),
    .ctl_fram_slip_advance(ctl_fram_slip_advance),
    .ctl_fram_slip_retard (ctl_fram_slip_retard)
);
