rtl/reb/pxo_reb_pkg.sv
rtl/reb/pxo_reb_own.sv
rtl/reb/pxo_reb.sv
