// Channel estimation checker binding

bind pxo_chest pxo_chest_chk u_pxo_chest_chk (.*);

bind pxo_chest_xcorr pxo_chest_xcorr_chk #(.SUM_W(SUM_W)) u_pxo_chest_xcorr_chk (.*);
