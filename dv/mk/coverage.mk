# Code coverage of the simulations of make test

COV_BUILD ?= build/cov
COV_EXCLUSIONS := dv/tests/coverage_exclusions.list
COV_MIN ?= 90
COV_TEST_TIMEOUT ?= 1800

# Every test of make test that runs a Verilator build. The model self-tests simulate no RTL.
COV_SUITE = $(filter-out model_%,$(TESTS))
COV_TESTS ?= $(COV_SUITE)
COV_ORDER = $(filter $(LONG_TESTS),$(COV_TESTS)) $(filter-out $(LONG_TESTS),$(COV_TESTS))

# Rebuild every simulation with coverage in its own build folder and run the tests there.
# COV_TESTS can name a subset, and the report then says so. make coverage-report reports the
# tests already run in the coverage build again without running them.
COV_MAKE = $(MAKE) --no-print-directory BUILD=$(COV_BUILD) COVERAGE=1 VENV=$(abspath $(VENV)) \
  TEST_TIMEOUT=$(COV_TEST_TIMEOUT)

.PHONY: coverage coverage-report coverage-run coverage-merge
coverage:
	@$(COV_MAKE) coverage-run

coverage-report:
	@$(COV_MAKE) coverage-merge

coverage-run:
	@[ "$(COVERAGE)" = 1 ] || { echo "coverage: run make coverage"; exit 1; }
	@echo "coverage: $(words $(COV_TESTS)) of $(words $(COV_SUITE)) simulation tests in $(BUILD)"
	@rm -rf $(COV_DATA) $(BUILD)/coverage.dat
	@mkdir -p $(COV_DATA)
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .status,$(COV_TESTS)))
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(COV_ORDER)) || true
	@$(MAKE) --no-print-directory coverage-merge

# Merge only the data files of the tests named, because COV_DATA can hold others
COV_FILES = $(foreach test,$(COV_TESTS),$(wildcard $(COV_DATA)/$(test).*.dat))

coverage-merge:
	@[ "$(COVERAGE)" = 1 ] || { echo "coverage: run make coverage-report"; exit 1; }
	@rm -f $(BUILD)/coverage.dat
	@failed=0; \
	dv/scripts/test_summary $(RESULTS) $(KNOWN_FAILURES) $(COV_TESTS) || failed=1; \
	echo "coverage: merging $(words $(COV_FILES)) data files"; \
	verilator_coverage --write $(BUILD)/coverage.dat $(COV_FILES) || failed=1; \
	$(PYTHON_HOST) dv/scripts/coverage_report --merged $(BUILD)/coverage.dat --data $(COV_DATA) \
	  --exclusions $(COV_EXCLUSIONS) --min $(COV_MIN) --suite "$(COV_SUITE)" \
	  --out $(BUILD)/coverage_report.txt $(COV_TESTS) || failed=1; \
	if [ $$failed -ne 0 ]; then echo "coverage: FAIL"; exit 1; fi; \
	echo "coverage: PASS"
