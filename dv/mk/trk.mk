# Tracking builds and unit test (the plain lint and elaboration builds are in sss.mk)

TRK_CHK_F := rtl/common/common_chk.f rtl/trk/trk_chk.f

LINT_BUILDS += trk_chk
LINT_TOP_trk_chk := pxo_trk
LINT_F_trk_chk := $(TRK_F) $(TRK_CHK_F)
