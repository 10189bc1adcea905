# Tracked end-to-end cases

TRACK_CASE_SRC := $(wildcard dv/model/pxo_model/*.py) dv/model/track_cases.py dv/model/back_cases.py

# Make a tracked case directory and replay it on pxo_top: test name, case type, seed
define pxo_track_case
$(call pxo_case_dir,$(1),dv/model/track_cases.py,$(2),$(3),$(TRACK_CASE_SRC))
$(call pxo_top_case,$(1),$(3),$(BUILD)/$(1)/case)
endef

# Six slots with a walking carrier and 10 ppm, and eight slots of a TDD pattern with uplink
# self-interference, FLL and DLL on, in make test. make case-track writes the cases, and
# make top-track replays them alone.
TOP_TRACK := top_e2e_track top_e2e_track_tdd
$(eval $(call pxo_track_case,top_e2e_track,e2e_track,431))
$(eval $(call pxo_track_case,top_e2e_track_tdd,e2e_track_tdd,432))

# Register writes while the loops run, a slip in a DMRS symbol, and a soft and a hard reset
# in mid-tracking followed by a second enable, each at FFT 512, in make test
TOP_TRACK += top_e2e_track_enable top_e2e_track_disable top_e2e_track_bw \
  top_e2e_track_dmrs_slip top_e2e_track_soft_reset top_e2e_track_hard_reset
$(eval $(call pxo_track_case,top_e2e_track_enable,e2e_track_enable,441))
$(eval $(call pxo_track_case,top_e2e_track_disable,e2e_track_disable,442))
$(eval $(call pxo_track_case,top_e2e_track_bw,e2e_track_bw,443))
$(eval $(call pxo_track_case,top_e2e_track_dmrs_slip,e2e_track_dmrs_slip,444))
$(eval $(call pxo_track_case,top_e2e_track_soft_reset,e2e_track_soft_reset,445))
$(eval $(call pxo_track_case,top_e2e_track_hard_reset,e2e_track_hard_reset,446))

# BACKOFF 0, which acts as 1, with the record's timing error, and the residual CFO of the
# record from a CDM group 1 port on allocations whose REs per group are no multiple of 16,
# DMRS types 1 and 2, each at FFT 512 with both loops on at zero gains, in make test
TOP_TRACK += top_e2e_track_backoff_min top_e2e_track_xcorr_type1 top_e2e_track_xcorr_type2
$(eval $(call pxo_track_case,top_e2e_track_backoff_min,e2e_track_backoff_min,462))
$(eval $(call pxo_track_case,top_e2e_track_xcorr_type1,e2e_track_xcorr_type1,463))
$(eval $(call pxo_track_case,top_e2e_track_xcorr_type2,e2e_track_xcorr_type2,464))

# A cell exactly half a subcarrier (15 kHz) off, found by a search at the real sample rate and
# then tracked, with the LLRs' hard decisions against the sent bits. It simulates about 11 ms,
# most of it at the real rate, so it runs only in make top-track.
TOP_TRACK_LONG := top_track_half
$(eval $(call pxo_case_dir,top_track_half,dv/model/track_half.py,half_sc,451,$(TRACK_CASE_SRC) dv/model/track_half.py dv/model/tests/search_wave.py))
$(eval $(call pxo_top_test,top_track_half,451,+test=top_track_half +case=$(BUILD)/top_track_half/case,7200))
TESTS := $(filter-out $(TOP_TRACK_LONG),$(TESTS))

.PHONY: case-track top-track
case-track: $(foreach t,$(TOP_TRACK) $(TOP_TRACK_LONG),$(BUILD)/$(t)/case/.made)
top-track: $(addprefix test-,$(TOP_TRACK) $(TOP_TRACK_LONG))
