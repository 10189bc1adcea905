rtl/dmrs/pxo_dmrs_gold.sv
rtl/dmrs/pxo_dmrs.sv
