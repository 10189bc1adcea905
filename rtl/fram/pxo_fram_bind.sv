// Framer checker binding

bind pxo_fram pxo_fram_chk u_pxo_fram_chk (.*);

bind pxo_fram_buf pxo_fram_buf_chk u_pxo_fram_buf_chk (.*);
