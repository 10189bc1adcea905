# Tracking builds and unit test

TRK_F := rtl/common/common.f rtl/trk/trk.f
TRK_CHK_F := rtl/common/common_chk.f rtl/trk/trk_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += trk trk_chk
LINT_TOP_trk := pxo_trk
LINT_F_trk := $(TRK_F)
LINT_TOP_trk_chk := pxo_trk
LINT_F_trk_chk := $(TRK_F) $(TRK_CHK_F)
ELAB_BUILDS += trk
ELAB_TOP_trk := pxo_trk
ELAB_F_trk := $(TRK_F)
