rtl/fram/pxo_fram_pkg.sv
rtl/fram/pxo_fram_grid.sv
rtl/fram/pxo_fram_phase.sv
rtl/fram/pxo_fram_rot.sv
rtl/fram/pxo_fram_buf.sv
rtl/fram/pxo_fram.sv
