rtl/mmse/pxo_mmse_recip_table.sv
dv/unit/mmse/pxo_mmse_rom_tb.sv
