# Channel estimator unit tests

CHEST_ROM_F := dv/unit/chest/chest_rom_tb.f

# Every word of the interpolator, noise and sine ROMs against the model's coefficient formulas
TESTS += chest_rom_unit
$(eval $(call pxo_verilate,chest_rom_unit_tb,pxo_chest_rom_tb,$(CHEST_ROM_F)))
$(eval $(call pxo_py_test,chest_rom_unit,dv/unit/chest/chest_rom_test.py,--sim $(BUILD)/chest_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/chest_rom_unit -- $(RUN_FLAGS) +verilator+seed+31))
test-chest_rom_unit: $(BUILD)/chest_rom_unit_tb/obj_dir/sim
