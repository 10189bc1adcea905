// Tracking checker binding

bind pxo_trk pxo_trk_chk u_pxo_trk_chk (.*);
