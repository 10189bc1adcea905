// Resource-element buffer checker binding

bind pxo_reb pxo_reb_chk u_pxo_reb_chk (.*);

bind pxo_reb_own pxo_reb_own_chk u_pxo_reb_own_chk (.*);
