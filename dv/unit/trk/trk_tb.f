dv/unit/trk/pxo_trk_tb.sv
