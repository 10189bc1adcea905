rtl/common/pxo_pkg.sv
rtl/common/pxo_rst_sync.sv
