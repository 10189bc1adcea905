rtl/chest/pxo_chest.sv
