rtl/dmrs/pxo_dmrs_chk.sv
rtl/dmrs/pxo_dmrs_occ_chk.sv
rtl/dmrs/pxo_dmrs_bind.sv
