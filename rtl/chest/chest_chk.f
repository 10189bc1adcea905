rtl/chest/pxo_chest_chk.sv
rtl/chest/pxo_chest_xcorr_chk.sv
rtl/chest/pxo_chest_walk_chk.sv
rtl/chest/pxo_chest_setup_chk.sv
rtl/chest/pxo_chest_bind.sv
