dv/unit/sss/pxo_sss_tb.sv
