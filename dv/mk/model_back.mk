# Back-end model self-tests, accuracy measurements and end-to-end cases

MODEL_BACK_SRC := $(wildcard dv/model/pxo_model/*.py) dv/model/back_cases.py

# Model self-tests: MMSE against double precision, equalizer, dispatch and records,
# DMRS extraction and channel estimation, and the drift rotation against a sampling offset
TESTS += model_back_mmse model_back_eq model_back_records model_back_chest model_back_drift
$(eval $(call pxo_py_test,model_back_mmse,dv/model/tests/test_back_mmse.py,))
$(eval $(call pxo_py_test,model_back_eq,dv/model/tests/test_back_eq.py,))
$(eval $(call pxo_py_test,model_back_records,dv/model/tests/test_back_records.py,))
$(eval $(call pxo_py_test,model_back_chest,dv/model/tests/test_back_chest.py,))
$(eval $(call pxo_py_test,model_back_drift,dv/model/tests/test_back_drift.py,))

# Two identical antennas without noise: flags, SINR, LLR size and the record count
TESTS += model_back_same_antennas
$(eval $(call pxo_py_test,model_back_same_antennas,dv/model/tests/test_back_same_antennas.py,))

# Accuracy targets of the bit-true model against its double-precision twin: EVM of a
# noiseless full carrier, and SINR over a reduced sweep that fits the CI budget
TESTS += model_back_evm model_back_sinr
$(eval $(call pxo_py_test,model_back_evm,dv/model/tests/test_back_evm.py,))
$(eval $(call pxo_py_test,model_back_sinr,dv/model/tests/test_back_sinr.py,--sweep reduced))

# EVM budget of the noiseless full carrier, one fixed-point stage at a time, outside make test
$(eval $(call pxo_py_test,model_back_evm_budget,dv/model/tests/evm_budget.py,))
.PHONY: model-evm-budget
model-evm-budget: test-model_back_evm_budget

# EVM of the noiseless full carrier over 64 channel draws per DMRS type, outside make test.
# Its 128 slot pairs take about nine minutes on one process, so it has its own time limit.
$(eval $(call pxo_py_test,model_back_evm_draws,dv/model/tests/evm_draws.py,))
test-model_back_evm_draws: TEST_TIMEOUT = 3600
.PHONY: model-evm-draws
model-evm-draws: test-model_back_evm_draws

# Full SINR sweep, outside make test. Its 66 points take about two hours on one process, so
# it has its own time limit.
$(eval $(call pxo_py_test,model_back_sinr_full,dv/model/tests/test_back_sinr.py,--sweep full))
test-model_back_sinr_full: TEST_TIMEOUT = 10800
.PHONY: model-sinr
model-sinr: test-model_back_sinr_full

# Make an end-to-end case directory from a seed, then replay it on pxo_top: test name,
# case type, seed. Cases are registered in top_back.mk, read after top.mk.
define pxo_back_case
$(call pxo_case_dir,$(1),dv/model/back_cases.py,$(2),$(3),$(MODEL_BACK_SRC))
$(call pxo_top_case,$(1),$(3),$(BUILD)/$(1)/case)
endef

# Make a full-load case and replay it on pxo_top without the interface dumps, which would
# cost more than the run: test name, case type, seed, wall-clock limit in seconds
define pxo_load_case
$(call pxo_case_dir,$(1),dv/model/back_cases.py,$(2),$(3),$(MODEL_BACK_SRC))
$(call pxo_top_test,$(1),$(3),+test=top_case +name=$(1) +case=$(BUILD)/$(1)/case,$(4))
endef
