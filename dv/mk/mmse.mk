# MMSE solver builds and unit test

MMSE_F := rtl/common/common.f rtl/mmse/mmse.f
MMSE_CHK_F := rtl/common/common_chk.f rtl/mmse/mmse_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += mmse mmse_chk
LINT_TOP_mmse := pxo_mmse
LINT_F_mmse := $(MMSE_F)
LINT_TOP_mmse_chk := pxo_mmse
LINT_F_mmse_chk := $(MMSE_F) $(MMSE_CHK_F)
ELAB_BUILDS += mmse
ELAB_TOP_mmse := pxo_mmse
ELAB_F_mmse := $(MMSE_F)

# Unit test against double precision, driven and checked by its script
TESTS += mmse_unit
$(eval $(call pxo_verilate,mmse_unit_tb,pxo_mmse_tb,$(MMSE_F) $(MMSE_CHK_F) dv/unit/mmse/mmse_tb.f))
$(eval $(call pxo_py_test,mmse_unit,dv/unit/mmse/mmse_test.py,--sim $(BUILD)/mmse_unit_tb/obj_dir/sim \
  --work $(BUILD)/mmse_unit --seed 21 --slots 64))
test-mmse_unit: $(BUILD)/mmse_unit_tb/obj_dir/sim

# Same test with the input always valid and slow releases, so that claims wait
TESTS += mmse_unit_full
$(eval $(call pxo_py_test,mmse_unit_full,dv/unit/mmse/mmse_test.py,--sim $(BUILD)/mmse_unit_tb/obj_dir/sim \
  --work $(BUILD)/mmse_unit_full --seed 22 --slots 48 --stall 0 --release-delay 400 --name mmse_unit_full))
test-mmse_unit_full: $(BUILD)/mmse_unit_tb/obj_dir/sim

# Every word of the reciprocal seed table against the model's table
TESTS += mmse_rom_unit
$(eval $(call pxo_verilate,mmse_rom_unit_tb,pxo_mmse_rom_tb,dv/unit/mmse/mmse_rom_tb.f))
$(eval $(call pxo_py_test,mmse_rom_unit,dv/unit/mmse/mmse_rom_test.py,--sim $(BUILD)/mmse_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/mmse_rom_unit -- $(RUN_FLAGS) +verilator+seed+35))
test-mmse_rom_unit: $(BUILD)/mmse_rom_unit_tb/obj_dir/sim
