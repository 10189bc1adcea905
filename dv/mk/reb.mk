# Resource-element buffer unit tests

REB_F := rtl/common/common.f rtl/reb/reb.f
REB_CHK_F := rtl/common/common_chk.f rtl/reb/reb_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += reb reb_chk
LINT_TOP_reb := pxo_reb
LINT_F_reb := $(REB_F)
LINT_TOP_reb_chk := pxo_reb
LINT_F_reb_chk := $(REB_F) $(REB_CHK_F)
ELAB_BUILDS += reb
ELAB_TOP_reb := pxo_reb
ELAB_F_reb := $(REB_F)

TESTS += reb_own_unit
$(eval $(call pxo_sv_test,reb_own_unit,tb_pxo_reb_own,$(REB_F) $(REB_CHK_F) dv/unit/reb/tb_pxo_reb_own.f,301))

# Every bin of three carriers written as the FFT sends it and read back on both ports
TESTS += reb_data_unit
$(eval $(call pxo_sv_test,reb_data_unit,tb_pxo_reb_data,$(REB_F) $(REB_CHK_F) dv/unit/reb/tb_pxo_reb_data.f,303))

# A written-over beat and two dropped claims in one cycle, twice, against a reference of the
# buffer's victims
TESTS += reb_own_victims_unit
$(eval $(call pxo_sv_test,reb_own_victims_unit,tb_pxo_reb_own_victims,$(REB_F) $(REB_CHK_F) dv/unit/reb/tb_pxo_reb_own_victims.f,302))
