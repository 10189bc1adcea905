dv/unit/mmse/pxo_mmse_tb.sv
