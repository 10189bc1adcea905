-f rtl/common/common.f
-f rtl/ctl/ctl.f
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
