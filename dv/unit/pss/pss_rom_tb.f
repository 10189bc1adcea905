rtl/common/pxo_pkg.sv
rtl/pss/pxo_pss_pkg.sv
rtl/pss/pxo_pss_fir_rom.sv
rtl/pss/pxo_pss_seq_rom.sv
dv/unit/pss/pxo_pss_rom_tb.sv
