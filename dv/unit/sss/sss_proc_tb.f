dv/unit/sss/pxo_sss_proc_tb.sv
