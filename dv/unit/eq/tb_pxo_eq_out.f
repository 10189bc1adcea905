dv/unit/eq/tb_pxo_eq_out.sv
