rtl/mmse/pxo_mmse.sv
