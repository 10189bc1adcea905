rtl/ctl/pxo_ctl_pkg.sv
rtl/ctl/pxo_ctl_status.sv
rtl/ctl/pxo_ctl_regs.sv
rtl/ctl/pxo_ctl_desc_chk.sv
rtl/ctl/pxo_ctl_queue.sv
rtl/ctl/pxo_ctl_inflight.sv
rtl/ctl/pxo_ctl_retire.sv
rtl/ctl/pxo_ctl_axi.sv
rtl/ctl/pxo_ctl_sr.sv
rtl/ctl/pxo_ctl.sv
