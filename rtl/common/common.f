rtl/common/pxo_pkg.sv
rtl/common/pxo_mem_pkg.sv
rtl/common/pxo_rst_sync.sv
rtl/common/pxo_ram_macro.sv
rtl/common/pxo_ram_sp.sv
rtl/common/pxo_rf_macro.sv
rtl/common/pxo_rf_1r1w.sv
rtl/common/pxo_fifo.sv
rtl/common/pxo_sat_count.sv
rtl/common/pxo_sincos_rom.sv
