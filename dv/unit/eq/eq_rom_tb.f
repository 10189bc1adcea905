rtl/eq/pxo_eq_trig_rom.sv
rtl/eq/pxo_eq_demap_rom.sv
dv/unit/eq/pxo_eq_rom_tb.sv
