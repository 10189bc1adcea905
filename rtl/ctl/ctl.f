rtl/ctl/pxo_ctl.sv
