# Cell-search model self-tests and the search target

TESTS += model_search
$(eval $(call pxo_py_test,model_search,dv/model/tests/test_search.py,))

# SSB half a subcarrier off the grid, the alignment load and a start after an open NCO load
TESTS += model_search_half
$(eval $(call pxo_py_test,model_search_half,dv/model/tests/search_half.py,))

# SSB index with the window backed off by half the cyclic prefix
TESTS += model_search_backoff
$(eval $(call pxo_py_test,model_search_backoff,dv/model/tests/search_backoff.py,))

# Detection rate of 200 searches on each of three inputs (AWGN, the fading channel, and a cell
# with one layer of traffic and TDD uplink), outside make test. The run takes hours on two
# processes, so it has its own time limit.
SEARCH_RATE_TIMEOUT ?= 7200
SEARCH_LONG_TIMEOUT ?= 172800
SEARCH_RATE_JOBS ?= 2

.PHONY: test-model_search_rate model-search
test-model_search_rate: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_search_rate: dv/model/tests/search_rate.py"
	@mkdir -p $(BUILD)/model_search_rate
	@dv/scripts/run_test model_search_rate $(SEARCH_LONG_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/search_rate.py --searches 200 --jobs $(SEARCH_RATE_JOBS)

model-search: test-model_search_rate

# False alarms of the PSS detector on inputs without an SSB and the search target, each at the
# candidate SRCH_THR factors, outside make test. About an hour on two processes.
.PHONY: test-model_search_threshold model-search-threshold
test-model_search_threshold: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_search_threshold: dv/model/tests/search_threshold.py"
	@mkdir -p $(BUILD)/model_search_threshold
	@dv/scripts/run_test model_search_threshold $(SEARCH_RATE_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/search_threshold.py --jobs $(SEARCH_RATE_JOBS)

model-search-threshold: test-model_search_threshold

# Searches without a cell that end FOUND, 1,000 of each of four inputs at the reset SRCH_THR and
# MAX_RESTARTS, outside make test. Many hours on two processes.
.PHONY: test-model_search_false model-search-false
test-model_search_false: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_search_false: dv/model/tests/search_false.py"
	@mkdir -p $(BUILD)/model_search_false
	@dv/scripts/run_test model_search_false $(SEARCH_LONG_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/search_false.py --searches 1000 --jobs $(SEARCH_RATE_JOBS)

model-search-false: test-model_search_false

# Every output field of the search model on the first ten searches of each statistics input,
# against the digests recorded before the model was sped up, outside make test. A few minutes
# on two processes.
.PHONY: test-model_search_same model-search-same
test-model_search_same: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_search_same: dv/model/tests/search_same.py"
	@dv/scripts/run_test model_search_same $(SEARCH_RATE_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/search_same.py --seeds 10 --jobs $(SEARCH_RATE_JOBS) \
	  --against dv/model/tests/search_same.json

model-search-same: test-model_search_same
