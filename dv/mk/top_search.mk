# Cell searches on pxo_top, compared with the bit-true search model

SEARCH_CASE_SRC := $(MODEL_SRC) $(MODEL_DIR)/search_case.py $(MODEL_DIR)/tests/search_wave.py \
  $(MODEL_DIR)/tests/search_rate.py
SEARCH_TIMEOUT := 7200

# Make a search case directory and replay it: test name, case type, seed, extra plusargs
define pxo_search_case
$(call pxo_case_dir,$(1),$(MODEL_DIR)/search_case.py,$(2),$(3),$(SEARCH_CASE_SRC))
$(call pxo_top_test,$(1),$(3),+test=top_search +name=$(1) +case=$(BUILD)/$(1)/case $(4),$(SEARCH_TIMEOUT))
endef

# Requests that meet a search, in make test
$(eval $(call pxo_top_test,top_search_meet,620,+test=top_search_meet))

# SLIP refused while a search runs, in make test
$(eval $(call pxo_top_test,top_search_slip,621,+test=top_search_slip))

# START around the end of a search, in make test. The first run finds the end from the rise of
# irq, and the others write START in the last cycle of the search and in the first after it.
SEARCH_END_FILE := $(BUILD)/top_search_end_measure/end_fall
$(eval $(call pxo_top_test,top_search_end_measure,622,+test=top_search_end +name=top_search_end_measure +meet=measure +end_file=$(SEARCH_END_FILE)))
$(eval $(call pxo_top_test,top_search_end_start,622,+test=top_search_end +name=top_search_end_start +meet=start +end_file=$(SEARCH_END_FILE)))
$(eval $(call pxo_top_test,top_search_end_start_after,622,+test=top_search_end +name=top_search_end_start_after +meet=start_after +end_file=$(SEARCH_END_FILE)))
test-top_search_end_start test-top_search_end_start_after: test-top_search_end_measure

# A return to acquisition after missed bursts, then a found cell, in make test. The whole
# search is about 27 ms at the real rate of FFT 512.
$(eval $(call pxo_search_case,top_search_return,return_found,609,))
LONG_TESTS += top_search_return

# Whole searches at the real sample rate, each several milliseconds of simulated time, run
# with make top-search
TOP_SEARCH_LONG := top_search_any_plus35 top_search_fixed_minus35 top_search_cfo_15k \
  top_search_false_first top_search_skip_middle top_search_no_cell top_search_soft_reset \
  top_search_hard_reset top_search_half_plus12k top_search_frame_found top_search_backoff_half \
  top_search_traffic_cell top_search_traffic_no_cell top_search_empty_first
$(eval $(call pxo_search_case,top_search_any_plus35,any_plus35,601,))
$(eval $(call pxo_search_case,top_search_fixed_minus35,fixed_minus35,602,+push=done))
$(eval $(call pxo_search_case,top_search_cfo_15k,cfo_15k,603,))
$(eval $(call pxo_search_case,top_search_false_first,false_first,604,))
$(eval $(call pxo_search_case,top_search_skip_middle,skip_middle,606,))
$(eval $(call pxo_search_case,top_search_no_cell,no_cell,605,))
$(eval $(call pxo_search_case,top_search_soft_reset,any_plus35,601,+abort=soft))
$(eval $(call pxo_search_case,top_search_hard_reset,any_plus35,601,+abort=hard))

# SSB half a subcarrier off the grid, and a descriptor pushed at SEARCH_DONE
$(eval $(call pxo_search_case,top_search_half_plus12k,half_plus12k,607,+push=done))

# SRCH_FRAME written while FOUND, refused with a slot in flight, and NCO_FREQ after the search
$(eval $(call pxo_search_case,top_search_frame_found,frame_found,601,))

# FFT window backed off by half the cyclic prefix
$(eval $(call pxo_search_case,top_search_backoff_half,backoff_half,608,))
# One layer of PDSCH and TDD uplink, with a cell and without one
$(eval $(call pxo_search_case,top_search_traffic_cell,traffic_cell,610,))
$(eval $(call pxo_search_case,top_search_traffic_no_cell,traffic_no_cell,611,))

# An empty first acquisition window, then the cell found in the next round
$(eval $(call pxo_search_case,top_search_empty_first,empty_first,612,))
TESTS := $(filter-out $(TOP_SEARCH_LONG),$(TESTS))

.PHONY: top-search
top-search:
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .status,$(TOP_SEARCH_LONG)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(TOP_SEARCH_LONG)) || true
	@dv/scripts/test_summary $(RESULTS) $(KNOWN_FAILURES) $(TOP_SEARCH_LONG)
