// MMSE solver checker binding

bind pxo_mmse pxo_mmse_chk u_pxo_mmse_chk (.*);
