# Tracking builds and unit test (the plain lint and elaboration builds are in sss.mk)

TRK_CHK_F := rtl/common/common_chk.f rtl/trk/trk_chk.f

LINT_BUILDS += trk_chk
LINT_TOP_trk_chk := pxo_trk
LINT_F_trk_chk := $(TRK_F) $(TRK_CHK_F)

# Unit test against an evaluation of the loop rules of the unit page
TESTS += trk_unit
$(eval $(call pxo_verilate,trk_unit_tb,pxo_trk_tb,$(TRK_F) $(TRK_CHK_F) dv/unit/trk/trk_tb.f))
$(eval $(call pxo_py_test,trk_unit,dv/unit/trk/trk_test.py,--sim $(BUILD)/trk_unit_tb/obj_dir/sim \
  --work $(BUILD)/trk_unit --seed 23 -- $(RUN_FLAGS) +verilator+seed+23))
test-trk_unit: $(BUILD)/trk_unit_tb/obj_dir/sim
