# DMRS extraction unit tests

DMRS_F := rtl/common/common.f rtl/common/common_chk.f rtl/dmrs/dmrs.f rtl/dmrs/dmrs_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += dmrs dmrs_chk
LINT_TOP_dmrs := pxo_dmrs
LINT_F_dmrs := rtl/common/common.f rtl/dmrs/dmrs.f
LINT_TOP_dmrs_chk := pxo_dmrs
LINT_F_dmrs_chk := $(DMRS_F)
ELAB_BUILDS += dmrs
ELAB_TOP_dmrs := pxo_dmrs
ELAB_F_dmrs := rtl/common/common.f rtl/dmrs/dmrs.f

# Release order of two double-symbol occasions, with a REB ready that drops now and then
TESTS += dmrs_release_unit
$(eval $(call pxo_sv_test,dmrs_release_unit,tb_pxo_dmrs_release,$(DMRS_F) dv/unit/dmrs/tb_pxo_dmrs_release.f,701))
