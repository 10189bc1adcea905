# End-to-end case replays on pxo_top, compared on every LLR, record and interface dump

# Cases in make test
$(eval $(call pxo_back_case,top_e2e_qpsk,e2e_qpsk,401))
$(eval $(call pxo_back_case,top_e2e_16qam,e2e_16qam,402))
$(eval $(call pxo_back_case,top_e2e_4l,e2e_4l,407))
$(eval $(call pxo_back_case,top_e2e_type2_double,e2e_type2_double,408))
$(eval $(call pxo_back_case,top_e2e_bwp,e2e_bwp,412))
$(eval $(call pxo_back_case,top_e2e_dispatch,e2e_dispatch,417))
$(eval $(call pxo_back_case,top_e2e_first_slot_high,e2e_first_slot_high,418))
$(eval $(call pxo_back_case,top_e2e_clamp,e2e_clamp,420))
$(eval $(call pxo_back_case,top_e2e_same_antennas,e2e_same_antennas,421))
$(eval $(call pxo_back_case,top_e2e_interp_2occ,e2e_interp_2occ,422))
$(eval $(call pxo_back_case,top_e2e_interp_3occ,e2e_interp_3occ,423))
$(eval $(call pxo_back_case,top_e2e_interp_4occ,e2e_interp_4occ,424))
$(eval $(call pxo_back_case,top_e2e_interp_double,e2e_interp_double,425))
$(eval $(call pxo_back_case,top_e2e_interp_switch,e2e_interp_switch,426))
$(eval $(call pxo_back_case,top_e2e_auto_30ns,e2e_auto_30ns,427))
$(eval $(call pxo_back_case,top_e2e_auto_100ns,e2e_auto_100ns,428))
$(eval $(call pxo_back_case,top_e2e_auto_300ns,e2e_auto_300ns,429))
$(eval $(call pxo_back_case,top_e2e_auto_300ns_high,e2e_auto_300ns_high,430))
$(eval $(call pxo_back_case,top_e2e_auto_30ns_low,e2e_auto_30ns_low,435))
$(eval $(call pxo_back_case,top_e2e_auto_narrow_later,e2e_auto_narrow_later,436))

# Noise and set-choice registers after short noise windows at high SNR, and INTERP with drift
$(eval $(call pxo_back_case,top_e2e_short_noise,e2e_short_noise,433))
$(eval $(call pxo_back_case,top_e2e_interp_sco,e2e_interp_sco,434))

# Rate-matching patterns that start before the allocation, with periods 3, 4, 0 and 15
$(eval $(call pxo_back_case,top_e2e_rm_offset,e2e_rm_offset,437))

# Layers only in CDM groups after group 0, DMRS types 1 and 2
$(eval $(call pxo_back_case,top_e2e_far_groups,e2e_far_groups,438))

# The largest DRIFT, so that the drift rotation passes through every quadrant
$(eval $(call pxo_back_case,top_e2e_drift_max,e2e_drift_max,439))

# Channel estimator edges: PRG size 4 on type 2, no noise window, a short PDSCH, DMRS at 13
$(eval $(call pxo_back_case,top_e2e_chest_edges,e2e_chest_edges,440))

# Two and three PDSCHs in one slot at full combined load
$(eval $(call pxo_back_case,top_e2e_pdsch2,e2e_pdsch2,423))
$(eval $(call pxo_back_case,top_e2e_pdsch3,e2e_pdsch3,424))

# One waveform at BACKOFF 36 (9N/128 at FFT 512) and at 80, which acts as 36, so both replays
# expect the same LLRs and records
$(eval $(call pxo_back_case,top_e2e_backoff_36,e2e_backoff_36,461))
$(eval $(call pxo_back_case,top_e2e_backoff_80,e2e_backoff_80,461))

# Longer cases, also run alone with make model-back-cases
TOP_BACK_LONG := top_e2e_64qam top_e2e_256qam top_e2e_2l top_e2e_3l top_e2e_type1_double \
  top_e2e_positions top_e2e_ssb_rm top_e2e_sink_random top_e2e_sink_long top_e2e_sco \
  top_e2e_sib1 top_e2e_full
$(eval $(call pxo_back_case,top_e2e_64qam,e2e_64qam,403))
$(eval $(call pxo_back_case,top_e2e_256qam,e2e_256qam,404))
$(eval $(call pxo_back_case,top_e2e_2l,e2e_2l,405))
$(eval $(call pxo_back_case,top_e2e_3l,e2e_3l,406))
$(eval $(call pxo_back_case,top_e2e_type1_double,e2e_type1_double,409))
$(eval $(call pxo_back_case,top_e2e_positions,e2e_positions,410))
$(eval $(call pxo_back_case,top_e2e_ssb_rm,e2e_ssb_rm,411))
$(eval $(call pxo_back_case,top_e2e_sink_random,e2e_sink_random,413))
$(eval $(call pxo_back_case,top_e2e_sink_long,e2e_sink_long,414))
$(eval $(call pxo_back_case,top_e2e_sco,e2e_sco,415))
$(eval $(call pxo_back_case,top_e2e_sib1,e2e_sib1,416))
$(eval $(call pxo_back_case,top_e2e_full,e2e_full,419))

.PHONY: model-back-cases
model-back-cases:
	@rm -f $(addprefix $(RESULTS)/,$(addsuffix .status,$(TOP_BACK_LONG)))
	@$(MAKE) --no-print-directory -k $(addprefix test-,$(TOP_BACK_LONG)) || true
	@dv/scripts/test_summary $(RESULTS) $(KNOWN_FAILURES) $(TOP_BACK_LONG)

# Full load for 40 slots with the latency check, in make test, and the same load in INTERP,
# which reports its latency figure, with make load-interp
$(eval $(call pxo_load_case,top_load,e2e_load,501,3600))
$(eval $(call pxo_load_case,top_load_interp,e2e_load_interp,501,3600))
TESTS := $(filter-out top_load_interp,$(TESTS))
LONG_TESTS += top_load

.PHONY: load-interp
load-interp: test-top_load_interp
