rtl/sss/pxo_sss_pkg.sv
rtl/sss/pxo_sss_proc.sv
