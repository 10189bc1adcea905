# Proximate-OFDM build and test

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
.DELETE_ON_ERROR:

# Tools and shared settings
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON_HOST ?= python3
FLOW_HOME ?= /opt/orfs/flow
ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
JOBS ?= $(shell nproc)
BUILD := build
RESULTS := $(BUILD)/results
VLT_WAIVERS := rtl/lint/pxo.vlt
KNOWN_FAILURES := dv/tests/known_failures.list
# Wall-clock limit of one test in seconds, sized for the slower builds with coverage counters
TEST_TIMEOUT ?= 1800

# Python environment for the model and the waveform generator
VENV := $(BUILD)/venv
PYTHON := $(abspath $(VENV))/bin/python
VENV_STAMP := $(VENV)/.installed
VENV_PACKAGES := numpy==2.4.6 scipy==1.17.1 importlib_resources==7.1.0 py3gpp==0.6.0

# Macro views read as black boxes by elab and synth
MACRO_LIBS := $(sort $(wildcard $(ASAP7_DIR)/lib/NLDM/fakeram*.lib $(ASAP7_DIR)/lib/NLDM/fakeregfile*.lib))

VERILATOR_LINT_FLAGS := --lint-only -Wall --quiet
SLANG_FLAGS := -q -Weverything -Werror
# The package holds the constants, types and functions of every unit, so a
# build of one unit leaves the others' unused.
SLANG_FLAGS += -Wno-unused-package-parameter -Wno-unused-package-typedef
SLANG_FLAGS += -Wno-unused-package-subroutine
# The common file list carries the whole library into every build.
SLANG_FLAGS += -Wno-unused-def
# Inputs that a unit deliberately ignores are reduced into a signal named unused_*, which
# Verilator's unused pattern accepts. slang has no such pattern, so the check is left to Verilator.
SLANG_FLAGS += -Wno-unused-but-set-variable
VERILATOR_SIM_FLAGS := --binary --timing --assert -Wall -x-assign unique -x-initial unique \
  --timescale 1ns/1ps --threads 1 -j $(JOBS)
VERILATOR_USER_FLAGS ?=
RUN_FLAGS := +verilator+rand+reset+2

# Simulations count lines, branches and cover points unless COVERAGE=0, so that make coverage
# reads the runs of make test. A counting build's binary sits behind a wrapper that gives every
# run its own data file in COV_DATA. A test named on a "test" line of the exclusions list runs
# in a plain build, and so does every build in COV_PLAIN_BUILDS.
COVERAGE ?= 1
COV_DATA := $(BUILD)/coverage
COV_EXCLUSIONS := dv/tests/coverage_exclusions.list
COV_PLAIN_TESTS := $(shell awk '$$1 == "test" { print $$2 }' $(COV_EXCLUSIONS))
COV_PLAIN_BUILDS :=
ifeq ($(COVERAGE),1)
export PXO_COV_DIR := $(abspath $(COV_DATA))
else
# A plain build writes no coverage data, so its runs must not remove the data files of the
# build that called it (make mutants runs its copies inside a counting make test)
unexport PXO_COV_DIR
endif

# Coverage flags and binary name of a build, decided when it is built
pxo_counts = $(if $(filter 1,$(COVERAGE)),$(if $(filter $(1),$(COV_PLAIN_BUILDS) $(COV_PLAIN_TESTS)),,1))
# The counters keep Verilator from splitting the window request and response structs, so it
# reports a false loop through them (UNOPTFLAT), which only costs simulation speed.
pxo_cov_flags = $(if $(call pxo_counts,$(1)),--coverage-line --coverage-user -Wno-UNOPTFLAT)
pxo_sim_binary = $(if $(call pxo_counts,$(1)),sim.bin,sim)

# Registries filled by the fragments
LINT_BUILDS :=
ELAB_BUILDS :=
TESTS :=
MUTANT_TESTS :=
LONG_TESTS :=

# List every source named by file lists, following nested -f lines
pxo_flist = $(shell dv/scripts/flist $(1))

# Build a Verilator binary: name, top module, file lists, extra flags. A marker file names
# the kind of build, so that switching COVERAGE rebuilds it.
define pxo_verilate
$(BUILD)/$(1)/counts-on $(BUILD)/$(1)/counts-off:
	@mkdir -p $(BUILD)/$(1)
	@rm -f $(BUILD)/$(1)/counts-on $(BUILD)/$(1)/counts-off
	@touch $$@

$(BUILD)/$(1)/obj_dir/sim: $(call pxo_flist,$(3)) $(VLT_WAIVERS) \
  $(BUILD)/$(1)/counts-$(if $(call pxo_counts,$(1)),on,off) | $(RESULTS)
	@echo "build $(1): verilator $(2)$$(if $$(call pxo_counts,$(1)),, without coverage counters)"
	@mkdir -p $(BUILD)/$(1)
	@$(VERILATOR) $(VERILATOR_SIM_FLAGS) $$(call pxo_cov_flags,$(1)) $(VERILATOR_USER_FLAGS) \
	  --top-module $(2) -Mdir $(BUILD)/$(1)/obj_dir -o $$(call pxo_sim_binary,$(1)) $(VLT_WAIVERS) $(4) \
	  $(addprefix -f ,$(3)) > $(BUILD)/$(1)/build.log 2>&1 \
	  || { cat $(BUILD)/$(1)/build.log; echo FAIL > $(RESULTS)/$(1).status; \
	       echo "build failed" > $(RESULTS)/$(1).reason; \
	       cp $(BUILD)/$(1)/build.log $(RESULTS)/$(1).log; exit 1; }
	$$(if $$(call pxo_counts,$(1)),@cp dv/scripts/cov_sim $$@)
endef

# Register a Verilator test: name, top module, file lists, seed, plusargs, extra flags
define pxo_sv_test
$(call pxo_verilate,$(1),$(2),$(3),$(6))
.PHONY: test-$(1)
test-$(1): $(BUILD)/$(1)/obj_dir/sim
	@echo "run $(1): seed $(4)"
	@dv/scripts/run_test $(1) $(TEST_TIMEOUT) $(RESULTS) -- \
	  $(BUILD)/$(1)/obj_dir/sim +verilator+seed+$(4) $(RUN_FLAGS) +test=$(1) $(5)
endef

# Register a Python test: name, script, arguments
define pxo_py_test
.PHONY: test-$(1)
test-$(1): $(VENV_STAMP) | $(RESULTS)
	@echo "run $(1): $(2)"
	@mkdir -p $(BUILD)/$(1)
	@dv/scripts/run_test $(1) $$(TEST_TIMEOUT) $(RESULTS) -- $(PYTHON) $(2) $(3)
endef

# Make a case directory with a generator script, for a test that replays it: test name,
# script, case type, seed, the sources the case depends on
define pxo_case_dir
$(BUILD)/$(1)/case/.made: $(5) $(VENV_STAMP) | $(RESULTS)
	@echo "case $(1): $(3) seed $(4)"
	@rm -rf $(BUILD)/$(1)/case
	@mkdir -p $(BUILD)/$(1)
	@$(PYTHON) $(2) $(3) --seed $(4) --out $(BUILD)/$(1)/case 2>&1 \
	  | tee $(BUILD)/$(1)/make_case.log \
	  || { echo FAIL > $(RESULTS)/$(1).status; echo "case generation failed" > $(RESULTS)/$(1).reason; \
	       cp $(BUILD)/$(1)/make_case.log $(RESULTS)/$(1).log; exit 1; }
	@touch $$@
test-$(1): $(BUILD)/$(1)/case/.made
endef

include $(sort $(wildcard dv/mk/*.mk))

.PHONY: all lint test elab venv mutants coverage pnr clean help
all: lint test elab

help:
	@echo "targets: lint test elab coverage formal mutants venv synth gate gate-top pnr clean"
	@echo "single runs: lint-<build> elab-<build> test-<test> synth-<unit>, pnr PNR_UNIT=<unit>, test TEST_SET=\"<tests>\""
	@echo "lint builds: $(LINT_BUILDS)"
	@echo "elab builds: $(ELAB_BUILDS)"
	@echo "tests: $(TESTS)"

$(RESULTS):
	@mkdir -p $@

# Lint every registered build with Verilator and slang
lint: $(addprefix lint-,$(LINT_BUILDS)) lint-regs
	@if [ -z "$(strip $(LINT_BUILDS))" ]; then echo "lint: no build registered"; exit 1; fi
	@echo "lint: $(words $(LINT_BUILDS)) builds clean, register header agrees"

# Compare the register header with the interface page and the package
.PHONY: lint-regs
lint-regs:
	@echo "lint regs: include/pxo_regs.h against doc/interface.rst and rtl/common/pxo_pkg.sv"
	@$(PYTHON_HOST) dv/scripts/check_regs

lint-%:
	@echo "lint $*: verilator"
	@$(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(LINT_TOP_$*) $(VLT_WAIVERS) \
	  $(addprefix -G,$(LINT_PARAMS_$*)) $(addprefix -f ,$(LINT_F_$*))
	@echo "lint $*: slang"
	@$(SLANG) $(SLANG_FLAGS) --top $(LINT_TOP_$*) $(addprefix -G ,$(LINT_PARAMS_$*)) \
	  $(addprefix -f ,$(LINT_F_$*))

# Elaborate every registered build in Yosys and reject latches, loops and bad drivers
elab: $(addprefix elab-,$(ELAB_BUILDS))
	@if [ -z "$(strip $(ELAB_BUILDS))" ]; then echo "elab: no build registered"; exit 1; fi
	@echo "elab: $(words $(ELAB_BUILDS)) builds clean"

elab-%:
	@echo "elab $*: yosys"
	@mkdir -p $(BUILD)/elab
	@[ -n "$(MACRO_LIBS)" ] || { echo "elab: no macro views under $(ASAP7_DIR)"; exit 1; }
	@TMPDIR=/tmp PXO_TOP=$(ELAB_TOP_$*) PXO_MACRO_LIBS="$(MACRO_LIBS)" PXO_FLISTS="$(ELAB_F_$*)" \
	  PXO_PARAMS="$(ELAB_PARAMS_$*)" \
	  PXO_DUMP=$(BUILD)/elab/$*.il \
	  $(YOSYS) -q -l $(BUILD)/elab/$*.log -c dv/scripts/elab.tcl \
	  || { echo "elab $*: FAIL, see $(BUILD)/elab/$*.log"; exit 1; }
	@echo "elab $*: clean"

# Run every registered test, or the tests named in TEST_SET, and summarize. The longest tests
# go first, so that they start as soon as their testbench is built and the short ones fill the
# other cores.
TEST_SET ?=
RUN_TESTS = $(if $(strip $(TEST_SET)),$(TEST_SET),$(TESTS))
TEST_ORDER = $(filter $(LONG_TESTS),$(RUN_TESTS)) $(filter-out $(LONG_TESTS),$(RUN_TESTS))
test:
	@$(if $(filter-out $(TESTS),$(TEST_SET)),echo "test: not a test of make test: $(filter-out $(TESTS),$(TEST_SET))"; exit 1,true)
	@$(if $(strip $(TEST_SET)),echo "test: $(words $(RUN_TESTS)) of the $(words $(TESTS)) tests (TEST_SET)",true)
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .status,$(RUN_TESTS)))
	@$(if $(strip $(RUN_TESTS)),$(MAKE) --no-print-directory -k -j $(JOBS) $(addprefix test-,$(TEST_ORDER)) || true,true)
	@dv/scripts/test_summary $(RESULTS) $(KNOWN_FAILURES) $(RUN_TESTS)

# Python environment
venv: $(VENV_STAMP)

$(VENV_STAMP):
	@echo "venv: creating $(VENV)"
	@rm -rf $(VENV)
	@$(PYTHON_HOST) -m venv $(VENV)
	@$(VENV)/bin/pip install --disable-pip-version-check --no-input -q $(VENV_PACKAGES)
	@$(PYTHON) -c "import numpy, py3gpp; print('venv: numpy', numpy.__version__, 'py3gpp ready')"
	@touch $@

# Apply each mutant of the table to a copy and run its test
mutants:
	@dv/scripts/mutants run dv/mutants/mutants.tsv

# Place and route one unit with the OpenROAD flow on ASAP7
PNR_UNIT ?=
NUM_CORES ?= $(shell nproc)
PNR_DIR = $(PNR_UNIT:pxo_%=%)

pnr:
ifeq ($(strip $(PNR_UNIT)),)
	@echo "pnr: the whole design (about 2.9 million cells) is too large to lay out here" >&2
	@echo "pnr: lay out one unit with make pnr PNR_UNIT=<unit>, one of: $(strip $(SYNTH_UNITS))" >&2
	@exit 1
else
	@if [ -z "$(filter $(PNR_UNIT),$(SYNTH_UNITS))" ]; then \
	  echo "pnr: $(PNR_UNIT) is not a unit, pick one of: $(strip $(SYNTH_UNITS))" >&2; exit 1; fi
	@echo "pnr: laying out $(PNR_UNIT) on $(NUM_CORES) cores in $(BUILD)/pnr/$(PNR_UNIT)"
	@mkdir -p $(BUILD)/pnr/$(PNR_UNIT)
	@$(MAKE) -C $(BUILD)/pnr/$(PNR_UNIT) -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(abspath syn/config.mk) PXO_ROOT=$(abspath .) \
	  PXO_PNR_TOP=$(PNR_UNIT) PXO_PNR_F="rtl/common/common.f rtl/$(PNR_DIR)/$(PNR_DIR).f" \
	  NUM_CORES=$(NUM_CORES) WORK_HOME=$(abspath $(BUILD)/pnr/$(PNR_UNIT))
	@syn/pnr_check $(BUILD)/pnr/$(PNR_UNIT)
endif

clean:
	rm -rf $(BUILD)
