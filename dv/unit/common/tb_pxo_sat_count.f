dv/unit/common/tb_pxo_sat_count.sv
