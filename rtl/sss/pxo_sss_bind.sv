// Search unit checker binding

bind pxo_sss pxo_sss_chk u_pxo_sss_chk (.*);
