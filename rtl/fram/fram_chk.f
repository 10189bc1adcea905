rtl/fram/pxo_fram_chk.sv
rtl/fram/pxo_fram_buf_chk.sv
rtl/fram/pxo_fram_bind.sv
