rtl/eq/pxo_eq_pkg.sv
rtl/eq/pxo_eq_trig_rom.sv
rtl/eq/pxo_eq_demap_rom.sv
rtl/eq/pxo_eq_walk.sv
rtl/eq/pxo_eq_issue.sv
rtl/eq/pxo_eq_join.sv
rtl/eq/pxo_eq_stats.sv
rtl/eq/pxo_eq_mac.sv
rtl/eq/pxo_eq_rot.sv
rtl/eq/pxo_eq_demap.sv
rtl/eq/pxo_eq_pack.sv
rtl/eq/pxo_eq_out.sv
rtl/eq/pxo_eq.sv
