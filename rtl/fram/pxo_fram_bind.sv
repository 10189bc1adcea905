// Framer checker binding

bind pxo_fram pxo_fram_chk u_pxo_fram_chk (.*);
