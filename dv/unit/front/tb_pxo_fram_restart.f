dv/unit/front/tb_pxo_fram_restart.sv
