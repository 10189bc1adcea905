rtl/reb/pxo_reb.sv
