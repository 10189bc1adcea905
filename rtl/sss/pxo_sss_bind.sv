// Search unit checker binding

bind pxo_sss pxo_sss_chk u_pxo_sss_chk (.*);

bind pxo_sss_seq pxo_sss_seq_chk u_pxo_sss_seq_chk (.*);
