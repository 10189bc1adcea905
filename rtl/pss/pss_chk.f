rtl/pss/pxo_pss_chk.sv
rtl/pss/pxo_pss_bind.sv
