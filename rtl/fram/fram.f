rtl/fram/pxo_fram.sv
