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

# LS values of random descriptors and REB contents against the bit-true model
TESTS += dmrs_ls_unit
$(eval $(call pxo_verilate,dmrs_ls_unit_tb,pxo_dmrs_ls_tb,$(DMRS_F) dv/unit/dmrs/dmrs_ls_tb.f))
$(eval $(call pxo_py_test,dmrs_ls_unit,dv/unit/dmrs/dmrs_ls_test.py,--sim $(BUILD)/dmrs_ls_unit_tb/obj_dir/sim \
  --work $(BUILD)/dmrs_ls_unit --seed 37 -- $(RUN_FLAGS) +verilator+seed+37))
test-dmrs_ls_unit: $(BUILD)/dmrs_ls_unit_tb/obj_dir/sim
