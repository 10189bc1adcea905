# Tracking-loop model self-tests and the tracking target

# Angle, span-by-span front end, FLL loads, DLL slips and the due point of the estimates
TESTS += model_track
$(eval $(call pxo_py_test,model_track,dv/model/tests/test_track.py,))

# DMRS timing and frequency estimates against a known delay and offset
TESTS += model_track_dmrs
$(eval $(call pxo_py_test,model_track_dmrs,dv/model/tests/test_track_dmrs.py,))

# Tracked residual CFO over 260 slots at FFT 4,096, bit-true and twin, outside make test.
# The run took 17 minutes on a loaded machine, so it has a limit of its own.
TRACK_TIMEOUT ?= 5400
.PHONY: test-model_track_cfo model-track
test-model_track_cfo: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_track_cfo: dv/model/tests/track_cfo.py"
	@dv/scripts/run_test model_track_cfo $(TRACK_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/track_cfo.py
model-track: test-model_track_cfo

# The same run with the DLL off, to separate the FLL from the timing loop
.PHONY: test-model_track_cfo_fll model-track-fll
test-model_track_cfo_fll: $(VENV_STAMP) | $(RESULTS)
	@echo "run model_track_cfo_fll: dv/model/tests/track_cfo.py --dll-bw 0"
	@dv/scripts/run_test model_track_cfo_fll $(TRACK_TIMEOUT) $(RESULTS) -- \
	  $(PYTHON) dv/model/tests/track_cfo.py --dll-bw 0 --name model_track_cfo_fll
model-track-fll: test-model_track_cfo_fll
