rtl/pss/pxo_pss_pkg.sv
rtl/pss/pxo_pss_fir_rom.sv
rtl/pss/pxo_pss_seq_rom.sv
rtl/pss/pxo_pss_mix.sv
rtl/pss/pxo_pss_fir.sv
rtl/pss/pxo_pss_corr.sv
rtl/pss/pxo_pss_comb.sv
rtl/pss/pxo_pss_mask.sv
rtl/pss/pxo_pss_det.sv
rtl/pss/pxo_pss.sv
