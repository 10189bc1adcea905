rtl/mmse/pxo_mmse_pkg.sv
rtl/mmse/pxo_mmse_recip_table.sv
rtl/mmse/pxo_mmse_recip.sv
rtl/mmse/pxo_mmse_gram.sv
rtl/mmse/pxo_mmse_norm.sv
rtl/mmse/pxo_mmse_ldl_col.sv
rtl/mmse/pxo_mmse_bound.sv
rtl/mmse/pxo_mmse_elim.sv
rtl/mmse/pxo_mmse_lane.sv
rtl/mmse/pxo_mmse_post.sv
rtl/mmse/pxo_mmse_wbuf.sv
rtl/mmse/pxo_mmse.sv
