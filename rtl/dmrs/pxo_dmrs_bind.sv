// DMRS extraction checker binding

bind pxo_dmrs pxo_dmrs_chk u_pxo_dmrs_chk (.*);
