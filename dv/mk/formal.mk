# Formal proofs

SBY ?= sby
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1200

# Each run is one task of one unit's sby file: the proof, then the reachability checks. The
# framer, FFT and buffer proofs form one chain, each taking the assertions of the one before
# as its assumptions.
FORMAL_RUNS := fram-prove fram-cover fft-prove fft-cover reb-prove reb-cover ctl-prove ctl-cover \
  grid-prove grid-cover

# Register a run: name, sby file, task. Any result but PASS (a failed assertion, an
# error, a time-out or an undecided proof) fails it.
define pxo_formal_run
.PHONY: formal-$(1)
formal-$(1):
	@mkdir -p $(FORMAL_DIR)
	@echo "formal $(1): sby $(2) task $(3)"
	@start=$$$$(date +%s); code=0; \
	TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f $(2) $(3) -d $(FORMAL_DIR)/$(1) \
	  > $(FORMAL_DIR)/$(1).log 2>&1 || code=$$$$?; \
	seconds=$$$$(( $$$$(date +%s) - start )); \
	result=$$$$(grep -o "DONE ([A-Z]*" $(FORMAL_DIR)/$(1).log | tail -n 1 | cut -d'(' -f2 || true); \
	if [ $$$$code -eq 0 ] && [ "$$$$result" = PASS ]; then \
	  echo "PASS in $$$$seconds s" > $(FORMAL_DIR)/$(1).status; \
	else \
	  echo "FAIL ($$$${result:-no result}, exit $$$$code) in $$$$seconds s" > $(FORMAL_DIR)/$(1).status; \
	  grep -E "failed assertion|unreached cover|ERROR" $(FORMAL_DIR)/$(1).log | head -n 5 || true; \
	fi; \
	echo "formal $(1): $$$$(cat $(FORMAL_DIR)/$(1).status), log in $(FORMAL_DIR)/$(1).log"; \
	[ $$$$code -eq 0 ] && [ "$$$$result" = PASS ]
endef

$(foreach run,$(FORMAL_RUNS),$(eval $(call pxo_formal_run,$(run),dv/formal/$(firstword $(subst -, ,$(run))).sby,$(lastword $(subst -, ,$(run))))))

# Run every proof, then fail unless each one passed
.PHONY: formal
formal:
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .status,$(FORMAL_RUNS)))
	@$(MAKE) --no-print-directory -k $(addprefix formal-,$(FORMAL_RUNS)) || true
	@failed=0; \
	for run in $(FORMAL_RUNS); do \
	  status=$$(cat $(FORMAL_DIR)/$$run.status 2>/dev/null || echo "NOT RUN"); \
	  echo "formal: $$run $$status"; \
	  case "$$status" in PASS*) ;; *) failed=1 ;; esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: FAIL"; exit 1; fi; \
	echo "formal: $(words $(FORMAL_RUNS)) runs passed"
