// Channel estimation checker binding

bind pxo_chest pxo_chest_chk u_pxo_chest_chk (.*);

bind pxo_chest_xcorr pxo_chest_xcorr_chk #(.SUM_W(SUM_W)) u_pxo_chest_xcorr_chk (.*);

bind pxo_chest_walk pxo_chest_walk_chk u_pxo_chest_walk_chk (.*);

bind pxo_chest_setup pxo_chest_setup_chk u_pxo_chest_setup_chk (.*);
