dv/unit/common/tb_pxo_rf_lane.sv
dv/unit/common/tb_pxo_rf_1r1w.sv
