dv/unit/chest/pxo_chest_tb.sv
