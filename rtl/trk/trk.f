rtl/trk/pxo_trk.sv
