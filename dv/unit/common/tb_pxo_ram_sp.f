dv/unit/common/tb_pxo_ram_lane.sv
dv/unit/common/tb_pxo_ram_sp.sv
