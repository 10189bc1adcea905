rtl/common/pxo_rst_sync.sv
