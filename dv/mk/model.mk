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
$(BUILD)/$(1)/case/.made: $(MODEL_SRC) $(VENV_STAMP) | $(RESULTS)
	@echo "case $(1): $(2) seed $(3)"
	@rm -rf $(BUILD)/$(1)/case
	@mkdir -p $(BUILD)/$(1)
	@$(PYTHON) $(MODEL_DIR)/make_case.py $(2) --seed $(3) --out $(BUILD)/$(1)/case 2>&1 \
	  | tee $(BUILD)/$(1)/make_case.log \
	  || { echo FAIL > $(RESULTS)/$(1).status; echo "case generation failed" > $(RESULTS)/$(1).reason; \
	       cp $(BUILD)/$(1)/make_case.log $(RESULTS)/$(1).log; exit 1; }
	@touch $$@
$(call pxo_top_case,$(1),$(3),$(BUILD)/$(1)/case)
test-$(1): $(BUILD)/$(1)/case/.made
endef
