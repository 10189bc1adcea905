rtl/dmrs/pxo_dmrs_pkg.sv
rtl/dmrs/pxo_dmrs_gold.sv
rtl/dmrs/pxo_dmrs_occ.sv
rtl/dmrs/pxo_dmrs_walk.sv
rtl/dmrs/pxo_dmrs_pipe.sv
rtl/dmrs/pxo_dmrs.sv
