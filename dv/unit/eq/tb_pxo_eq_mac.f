dv/unit/eq/tb_pxo_eq_mac.sv
