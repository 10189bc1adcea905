rtl/ctl/pxo_ctl_chk.sv
rtl/ctl/pxo_ctl_bind.sv
