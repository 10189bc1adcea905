# Resource-element buffer unit tests

REB_F := rtl/common/common.f rtl/reb/reb.f
REB_CHK_F := rtl/common/common_chk.f rtl/reb/reb_chk.f

TESTS += reb_own_unit
$(eval $(call pxo_sv_test,reb_own_unit,tb_pxo_reb_own,$(REB_F) $(REB_CHK_F) dv/unit/reb/tb_pxo_reb_own.f,301))

# A written-over beat and two dropped claims in one cycle, twice, against a reference of the
# buffer's victims
TESTS += reb_own_victims_unit
$(eval $(call pxo_sv_test,reb_own_victims_unit,tb_pxo_reb_own_victims,$(REB_F) $(REB_CHK_F) dv/unit/reb/tb_pxo_reb_own_victims.f,302))
