-f rtl/common/common.f
dv/gate/pxo_gate_vlt_macros.sv
-f rtl/ingress/ingress.f
-f rtl/fram/fram.f
-f rtl/fft/fft.f
-f rtl/reb/reb.f
-f rtl/dmrs/dmrs.f
-f rtl/chest/chest.f
-f rtl/mmse/mmse.f
-f rtl/eq/eq.f
-f rtl/pss/pss.f
-f rtl/sss/sss.f
-f rtl/trk/trk.f
rtl/top/pxo_top.sv
-f rtl/common/common_chk.f
-f rtl/ingress/ingress_chk.f
-f rtl/fram/fram_chk.f
-f rtl/fft/fft_chk.f
-f rtl/reb/reb_chk.f
-f rtl/dmrs/dmrs_chk.f
-f rtl/chest/chest_chk.f
-f rtl/mmse/mmse_chk.f
-f rtl/eq/eq_chk.f
-f rtl/pss/pss_chk.f
-f rtl/sss/sss_chk.f
-f rtl/trk/trk_chk.f
