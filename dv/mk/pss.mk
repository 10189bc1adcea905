# PSS detector builds and unit test

PSS_F := rtl/common/common.f rtl/pss/pss.f
PSS_CHK_F := rtl/common/common_chk.f rtl/pss/pss_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += pss pss_chk
LINT_TOP_pss := pxo_pss
LINT_F_pss := $(PSS_F)
LINT_TOP_pss_chk := pxo_pss
LINT_F_pss_chk := $(PSS_F) $(PSS_CHK_F)
ELAB_BUILDS += pss
ELAB_TOP_pss := pxo_pss
ELAB_F_pss := $(PSS_F)

# Unit test against a direct NumPy evaluation of the unit page
TESTS += pss_unit
$(eval $(call pxo_verilate,pss_unit_tb,pxo_pss_tb,$(PSS_F) $(PSS_CHK_F) dv/unit/pss/pss_tb.f,dv/unit/pss/pss_tb.vlt))
$(eval $(call pxo_py_test,pss_unit,dv/unit/pss/pss_test.py,--sim $(BUILD)/pss_unit_tb/obj_dir/sim \
  --work $(BUILD)/pss_unit --seed 17 -- $(RUN_FLAGS) +verilator+seed+17))
test-pss_unit: $(BUILD)/pss_unit_tb/obj_dir/sim

# Every word of the decimation filter and PSS waveform tables against the search model
TESTS += pss_rom_unit
$(eval $(call pxo_verilate,pss_rom_unit_tb,pxo_pss_rom_tb,dv/unit/pss/pss_rom_tb.f,-Wno-UNUSEDPARAM))
$(eval $(call pxo_py_test,pss_rom_unit,dv/unit/pss/pss_rom_test.py,--sim $(BUILD)/pss_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/pss_rom_unit -- $(RUN_FLAGS) +verilator+seed+36))
test-pss_rom_unit: $(BUILD)/pss_rom_unit_tb/obj_dir/sim
