// DMRS extraction checker binding

bind pxo_dmrs pxo_dmrs_chk u_pxo_dmrs_chk (
    .*,
    .credit_used_q(u_walk.credit_used_q),
    .tag_valid_q  (u_pipe.tag_valid_q),
    .s3_emit      (u_pipe.s3_emit)
);

bind pxo_dmrs_occ pxo_dmrs_occ_chk u_pxo_dmrs_occ_chk (.*);
