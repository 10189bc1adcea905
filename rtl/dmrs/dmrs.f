rtl/dmrs/pxo_dmrs.sv
