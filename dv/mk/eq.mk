# Equalizer unit tests

EQ_F := rtl/common/common.f rtl/common/common_chk.f rtl/eq/eq.f rtl/eq/eq_chk.f
EQ_UNIT_F := rtl/common/common.f rtl/eq/eq.f
EQ_CHK_F := rtl/common/common_chk.f rtl/eq/eq_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += eq eq_chk
LINT_TOP_eq := pxo_eq
LINT_F_eq := $(EQ_UNIT_F)
LINT_TOP_eq_chk := pxo_eq
LINT_F_eq_chk := $(EQ_UNIT_F) $(EQ_CHK_F)
ELAB_BUILDS += eq
ELAB_TOP_eq := pxo_eq
ELAB_F_eq := $(EQ_UNIT_F)

# The LLR output stage under a soft reset, with the first beat held and with a stalling sink
TESTS += eq_out_unit
$(eval $(call pxo_sv_test,eq_out_unit,tb_pxo_eq_out,$(EQ_F) dv/unit/eq/tb_pxo_eq_out.f,601,,-Wno-UNUSEDPARAM))

# Every word of the drift sine table and the demapper table against the model's formulas
TESTS += eq_rom_unit
$(eval $(call pxo_verilate,eq_rom_unit_tb,pxo_eq_rom_tb,dv/unit/eq/eq_rom_tb.f))
$(eval $(call pxo_py_test,eq_rom_unit,dv/unit/eq/eq_rom_test.py,--sim $(BUILD)/eq_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/eq_rom_unit -- $(RUN_FLAGS) +verilator+seed+32))
test-eq_rom_unit: $(BUILD)/eq_rom_unit_tb/obj_dir/sim

# The join and W y against the model, with random gaps between resource elements
TESTS += eq_mac_unit
$(eval $(call pxo_verilate,eq_mac_unit_tb,tb_pxo_eq_mac,$(EQ_F) dv/unit/eq/tb_pxo_eq_mac.f,-Wno-UNUSEDPARAM))
$(eval $(call pxo_py_test,eq_mac_unit,dv/unit/eq/eq_mac_test.py,--sim $(BUILD)/eq_mac_unit_tb/obj_dir/sim \
  --work $(BUILD)/eq_mac_unit --seed 41 --count 4000))
test-eq_mac_unit: $(BUILD)/eq_mac_unit_tb/obj_dir/sim

# Same with both exponents over their whole range and no gaps
TESTS += eq_mac_unit_wide
$(eval $(call pxo_py_test,eq_mac_unit_wide,dv/unit/eq/eq_mac_test.py,--sim $(BUILD)/eq_mac_unit_tb/obj_dir/sim \
  --work $(BUILD)/eq_mac_unit_wide --seed 42 --count 3000 --gaps 0 --wide --name eq_mac_unit_wide))
test-eq_mac_unit_wide: $(BUILD)/eq_mac_unit_tb/obj_dir/sim
