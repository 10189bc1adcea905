# Sink held over more than two slots, replayed on pxo_top

HOLD_CASE_SRC := $(wildcard dv/model/pxo_model/*.py) dv/model/back_cases.py dv/model/hold_cases.py

# Make a held-sink case directory and replay it: test name, case type, seed, and the dump
# flag when the interface dumps are compared
define pxo_hold_case
$(call pxo_case_dir,$(1),dv/model/hold_cases.py,$(2),$(3),$(HOLD_CASE_SRC))
$(call pxo_top_test,$(1),$(3),+test=top_case +name=$(1) +case=$(BUILD)/$(1)/case$(if $(4), +dump=$(BUILD)/$(1)))
endef

# Three descriptors of 22 beats in all, each within the 34 held beats, complete OK with every
# LLR and record exact and every interface dump compared
$(eval $(call pxo_hold_case,top_hold_three,e2e_hold_three,461,dump))

# Descriptors of 9, 9, 4 and 12 beats fill the 34 held beats and complete OK, and the fifth
# completes OVERRUN with its full count. Its sets and weights are not defined, so the dumps
# are left out.
$(eval $(call pxo_hold_case,top_hold_boundary,e2e_hold_boundary,462,))

# One descriptor of 69 beats completes OVERRUN, and its leading LLRs that match the model
# measure the beats held while the sink was stalled
$(eval $(call pxo_hold_case,top_hold_measure,e2e_hold_measure,463,))

.PHONY: top-hold
top-hold: test-top_hold_three test-top_hold_boundary test-top_hold_measure
