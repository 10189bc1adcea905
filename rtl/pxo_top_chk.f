-f rtl/common/common_chk.f
-f rtl/ctl/ctl_chk.f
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
