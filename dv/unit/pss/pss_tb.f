dv/unit/pss/pxo_pss_tb.sv
