# Bit-true model self-tests and front-end case replays

MODEL_DIR := dv/model
MODEL_SRC := $(wildcard $(MODEL_DIR)/pxo_model/*.py) $(MODEL_DIR)/make_case.py

# Model self-tests: FFT against numpy.fft, waveform against py3gpp, front-end accounting
TESTS += model_fft model_wavegen model_front
$(eval $(call pxo_py_test,model_fft,$(MODEL_DIR)/tests/test_fft.py,))
$(eval $(call pxo_py_test,model_wavegen,$(MODEL_DIR)/tests/test_wavegen.py,))
$(eval $(call pxo_py_test,model_front,$(MODEL_DIR)/tests/test_front.py,))

# Make a case directory of a case type from a seed, then replay it on pxo_top:
# test name, case type, seed. The cases are registered in top_front.mk, which is read
# after top.mk defines pxo_top_case.
define pxo_model_case
$(call pxo_case_dir,$(1),$(MODEL_DIR)/make_case.py,$(2),$(3),$(MODEL_SRC))
$(call pxo_top_case,$(1),$(3),$(BUILD)/$(1)/case)
endef
