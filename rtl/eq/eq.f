rtl/eq/pxo_eq.sv
