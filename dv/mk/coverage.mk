# Code coverage of the runs of make test

COV_MIN ?= 90

# The simulation tests of make test, or of its TEST_SET. The model self-tests simulate no RTL.
COV_SUITE = $(filter-out model_%,$(TESTS))
COV_TESTS = $(filter-out model_%,$(RUN_TESTS))

# Merge and report the data that the last make test left. Asked for in one command with test,
# coverage waits for it.
.PHONY: coverage
coverage: | $(filter test,$(MAKECMDGOALS))
	@[ "$(COVERAGE)" = 1 ] || { echo "coverage: FAIL, a build with COVERAGE=0 has no counters"; exit 1; }
	@echo "coverage: reading $(COV_DATA) and $(RESULTS)"
	@$(PYTHON_HOST) dv/scripts/coverage_report --data $(COV_DATA) --results $(RESULTS) \
	  --known $(KNOWN_FAILURES) --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) \
	  --suite "$(COV_SUITE)" --merged $(BUILD)/coverage.dat --out $(BUILD)/coverage_report.txt \
	  $(COV_TESTS)
