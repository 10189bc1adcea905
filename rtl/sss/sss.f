rtl/sss/pxo_sss_pkg.sv
rtl/sss/pxo_sss_freq.sv
rtl/sss/pxo_sss_corr.sv
rtl/sss/pxo_sss_dmrs.sv
rtl/sss/pxo_sss_proc.sv
rtl/sss/pxo_sss_regs.sv
rtl/sss/pxo_sss_acq.sv
rtl/sss/pxo_sss_slot.sv
rtl/sss/pxo_sss_regrid.sv
rtl/sss/pxo_sss_excl.sv
rtl/sss/pxo_sss_seq.sv
rtl/sss/pxo_sss.sv
