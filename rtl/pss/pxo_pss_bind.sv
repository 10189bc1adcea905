// PSS detector checker binding

bind pxo_pss pxo_pss_chk u_pxo_pss_chk (.*);
