rtl/trk/pxo_trk_pkg.sv
rtl/trk/pxo_trk_cp.sv
rtl/trk/pxo_trk_norm.sv
rtl/trk/pxo_trk_angle.sv
rtl/trk/pxo_trk_fll.sv
rtl/trk/pxo_trk_dmrs.sv
rtl/trk/pxo_trk_dll.sv
rtl/trk/pxo_trk_regs.sv
rtl/trk/pxo_trk.sv
