// Equalizer checker binding

bind pxo_eq pxo_eq_chk u_pxo_eq_chk (.*);
