dv/unit/front/tb_pxo_front_trk.sv
