# Channel estimator builds and unit tests

CHEST_F := rtl/common/common.f rtl/chest/chest.f
CHEST_CHK_F := rtl/common/common_chk.f rtl/chest/chest_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += pxo_chest pxo_chest_chk
LINT_TOP_pxo_chest := pxo_chest
LINT_F_pxo_chest := $(CHEST_F)
LINT_TOP_pxo_chest_chk := pxo_chest
LINT_F_pxo_chest_chk := $(CHEST_F) $(CHEST_CHK_F)
ELAB_BUILDS += pxo_chest
ELAB_TOP_pxo_chest := pxo_chest
ELAB_F_pxo_chest := $(CHEST_F)

CHEST_ROM_F := dv/unit/chest/chest_rom_tb.f

# Every word of the interpolator, noise and sine ROMs against the model's coefficient formulas
TESTS += chest_rom_unit
$(eval $(call pxo_verilate,chest_rom_unit_tb,pxo_chest_rom_tb,$(CHEST_ROM_F)))
$(eval $(call pxo_py_test,chest_rom_unit,dv/unit/chest/chest_rom_test.py,--sim $(BUILD)/chest_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/chest_rom_unit -- $(RUN_FLAGS) +verilator+seed+31))
test-chest_rom_unit: $(BUILD)/chest_rom_unit_tb/obj_dir/sim

# LS beats of several descriptors in, channel sets and reports against the model
TESTS += chest_unit
$(eval $(call pxo_verilate,chest_unit_tb,pxo_chest_tb,$(CHEST_F) $(CHEST_CHK_F) dv/unit/chest/chest_tb.f))
$(eval $(call pxo_py_test,chest_unit,dv/unit/chest/chest_test.py,--sim $(BUILD)/chest_unit_tb/obj_dir/sim \
  --work $(BUILD)/chest_unit --seed 41))
test-chest_unit: $(BUILD)/chest_unit_tb/obj_dir/sim
