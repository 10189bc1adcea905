// Channel estimation checker binding

bind pxo_chest pxo_chest_chk u_pxo_chest_chk (.*);
