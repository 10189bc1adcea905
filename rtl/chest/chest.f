rtl/chest/pxo_chest_pkg.sv
rtl/chest/pxo_chest_sin_rom.sv
rtl/chest/pxo_chest_wiener_rom.sv
rtl/chest/pxo_chest_noise_rom.sv
rtl/chest/pxo_chest_rot.sv
rtl/chest/pxo_chest_ingest.sv
rtl/chest/pxo_chest_store.sv
rtl/chest/pxo_chest_setup.sv
rtl/chest/pxo_chest_walk.sv
rtl/chest/pxo_chest_mac.sv
rtl/chest/pxo_chest_noise.sv
rtl/chest/pxo_chest_out.sv
rtl/chest/pxo_chest_xcorr.sv
rtl/chest/pxo_chest_select.sv
rtl/chest/pxo_chest_regs.sv
rtl/chest/pxo_chest.sv
