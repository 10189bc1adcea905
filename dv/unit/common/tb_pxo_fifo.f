dv/unit/common/tb_pxo_fifo_lane.sv
dv/unit/common/tb_pxo_fifo.sv
