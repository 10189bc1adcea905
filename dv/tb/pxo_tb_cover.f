dv/tb/pxo_tb_cover.sv
