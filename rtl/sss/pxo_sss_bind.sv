// Search unit checker binding

bind pxo_sss pxo_sss_chk u_pxo_sss_chk (.*);

bind pxo_sss_seq pxo_sss_seq_chk u_pxo_sss_seq_chk (.*);

bind pxo_sss_excl pxo_sss_excl_chk u_pxo_sss_excl_chk (.*);
