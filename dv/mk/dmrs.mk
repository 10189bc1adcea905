# DMRS extraction unit tests

DMRS_F := rtl/common/common.f rtl/common/common_chk.f rtl/dmrs/dmrs.f rtl/dmrs/dmrs_chk.f

# Release order of two double-symbol occasions, with a REB ready that drops now and then
TESTS += dmrs_release_unit
$(eval $(call pxo_sv_test,dmrs_release_unit,tb_pxo_dmrs_release,$(DMRS_F) dv/unit/dmrs/tb_pxo_dmrs_release.f,701))
