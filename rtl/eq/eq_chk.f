rtl/eq/pxo_eq_chk.sv
rtl/eq/pxo_eq_walk_chk.sv
rtl/eq/pxo_eq_bind.sv
