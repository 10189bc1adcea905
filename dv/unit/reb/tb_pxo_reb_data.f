dv/unit/reb/tb_pxo_reb_data.sv
