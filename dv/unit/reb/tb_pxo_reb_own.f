dv/unit/reb/tb_pxo_reb_own_bench.sv
dv/unit/reb/tb_pxo_reb_own.sv
