rtl/sss/pxo_sss_chk.sv
rtl/sss/pxo_sss_seq_chk.sv
rtl/sss/pxo_sss_excl_chk.sv
rtl/sss/pxo_sss_bind.sv
