rtl/mmse/pxo_mmse_chk.sv
rtl/mmse/pxo_mmse_wbuf_chk.sv
rtl/mmse/pxo_mmse_bind.sv
