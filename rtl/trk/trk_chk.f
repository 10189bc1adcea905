rtl/trk/pxo_trk_chk.sv
rtl/trk/pxo_trk_bind.sv
