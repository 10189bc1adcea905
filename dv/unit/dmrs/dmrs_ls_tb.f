dv/unit/dmrs/pxo_dmrs_ls_tb.sv
