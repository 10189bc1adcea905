rtl/chest/pxo_chest_wiener_rom.sv
rtl/chest/pxo_chest_noise_rom.sv
rtl/chest/pxo_chest_sin_rom.sv
dv/unit/chest/pxo_chest_rom_tb.sv
