# FFT builds and unit test

FFT_F := rtl/common/common.f rtl/fft/fft.f
FFT_CHK_F := rtl/common/common_chk.f rtl/fft/fft_chk.f

# Lint the unit alone and with its checkers, and elaborate it alone
LINT_BUILDS += fft fft_chk
LINT_TOP_fft := pxo_fft
LINT_F_fft := $(FFT_F)
LINT_TOP_fft_chk := pxo_fft
LINT_F_fft_chk := $(FFT_F) $(FFT_CHK_F)
ELAB_BUILDS += fft
ELAB_TOP_fft := pxo_fft
ELAB_F_fft := $(FFT_F)

# Unit test against numpy.fft, driven and checked by its script
TESTS += fft_unit
$(eval $(call pxo_verilate,fft_unit_tb,pxo_fft_tb,$(FFT_F) $(FFT_CHK_F) dv/unit/fft/fft_tb.f))
$(eval $(call pxo_py_test,fft_unit,dv/unit/fft/fft_test.py,--sim $(BUILD)/fft_unit_tb/obj_dir/sim \
  --work $(BUILD)/fft_unit --seed 11 -- $(RUN_FLAGS) +verilator+seed+11))
test-fft_unit: $(BUILD)/fft_unit_tb/obj_dir/sim

# Every word of the twiddle octant table against the model's twiddles
TESTS += fft_rom_unit
$(eval $(call pxo_verilate,fft_rom_unit_tb,pxo_fft_rom_tb,dv/unit/fft/fft_rom_tb.f))
$(eval $(call pxo_py_test,fft_rom_unit,dv/unit/fft/fft_rom_test.py,--sim $(BUILD)/fft_rom_unit_tb/obj_dir/sim \
  --work $(BUILD)/fft_rom_unit -- $(RUN_FLAGS) +verilator+seed+34))
test-fft_rom_unit: $(BUILD)/fft_rom_unit_tb/obj_dir/sim
