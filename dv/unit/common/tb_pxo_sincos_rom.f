rtl/common/pxo_sincos_rom.sv
dv/unit/common/tb_pxo_sincos_rom.sv
