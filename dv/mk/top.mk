# Top-level testbench and tests

TOP_TB_F := rtl/pxo_top.f rtl/pxo_top_chk.f dv/tb/pxo_tb.f dv/tests/top_tests.f
TOP_TB_FLAGS := --no-sched-zero-delay -DPXO_TB_UNIT_MON dv/tb/pxo_tb.vlt

# One build serves every top-level test. With counters it also holds the test plan's cover
# points, which read internal signals, and a plain build serves the tests that run without.
ifeq ($(COVERAGE),1)
$(eval $(call pxo_verilate,top_tb,pxo_top_tests,$(TOP_TB_F) dv/tb/pxo_tb_cover.f, \
  $(TOP_TB_FLAGS) -DPXO_TB_COVER))
COV_PLAIN_BUILDS += top_tb_plain
$(eval $(call pxo_verilate,top_tb_plain,pxo_top_tests,$(TOP_TB_F),$(TOP_TB_FLAGS)))
else
$(eval $(call pxo_verilate,top_tb,pxo_top_tests,$(TOP_TB_F),$(TOP_TB_FLAGS)))
endif
top_tb_sim = $(BUILD)/$(if $(filter 1,$(COVERAGE)),$(if $(call pxo_counts,$(1)),top_tb,top_tb_plain),top_tb)/obj_dir/sim

# Register a top-level test: name, seed, plusargs, and a wall-clock limit in seconds when
# the test needs more than TEST_TIMEOUT
define pxo_top_test
TESTS += $(1)
.PHONY: test-$(1)
test-$(1): $(call top_tb_sim,$(1))
	@echo "run $(1): seed $(2)$(if $(call pxo_counts,$(1)),, without coverage counters)"
	@mkdir -p $(BUILD)/$(1)
	@dv/scripts/run_test $(1) $(or $(4),$(TEST_TIMEOUT)) $(RESULTS) -- \
	  $(call top_tb_sim,$(1)) +verilator+seed+$(2) $(RUN_FLAGS) +seed=$(2) $(3)
endef

# Register a replay of a case directory: name, seed, case directory
define pxo_top_case
$(call pxo_top_test,$(1),$(2),+test=top_case +name=$(1) +case=$(3) +dump=$(BUILD)/$(1))
endef

# Control tests
$(eval $(call pxo_top_test,top_regs,201,+test=top_regs))
$(eval $(call pxo_top_test,top_desc_checks,202,+test=top_desc_checks))
$(eval $(call pxo_top_test,top_queue,203,+test=top_queue))
$(eval $(call pxo_top_test,top_dispatch,204,+test=top_dispatch))
$(eval $(call pxo_top_test,top_inflight,205,+test=top_inflight))
$(eval $(call pxo_top_test,top_axi_err,206,+test=top_axi_err))
$(eval $(call pxo_top_test,top_ring_full,207,+test=top_ring_full))
$(eval $(call pxo_top_test,top_irq,208,+test=top_irq))
$(eval $(call pxo_top_test,top_soft_reset,209,+test=top_soft_reset))
$(eval $(call pxo_top_test,top_hard_reset,210,+test=top_hard_reset))
$(eval $(call pxo_top_test,top_llr_count,211,+test=top_llr_count))
$(eval $(call pxo_top_test,top_meet,212,+test=top_meet))
$(eval $(call pxo_top_test,top_overrun,213,+test=top_overrun))
$(eval $(call pxo_top_test,top_hold_beats,223,+test=top_hold_beats))
$(eval $(call pxo_top_test,top_slot_renumber,214,+test=top_slot_renumber))
$(eval $(call pxo_top_test,top_claim_after_done,215,+test=top_claim_after_done,1800))
$(eval $(call pxo_top_test,top_disable_inflight,216,+test=top_disable_inflight))
$(eval $(call pxo_top_test,top_lock_meet,217,+test=top_lock_meet))
$(eval $(call pxo_top_test,top_carrier_lock,218,+test=top_carrier_lock))
$(eval $(call pxo_top_test,top_config_settle,224,+test=top_config_settle))
$(eval $(call pxo_top_test,top_abort_first_beat,219,+test=top_abort_first_beat))
$(eval $(call pxo_top_test,top_abort_stalling,220,+test=top_abort_stalling +delay=0))
$(eval $(call pxo_top_test,top_abort_stalling_odd,221,+test=top_abort_stalling +name=top_abort_stalling_odd +delay=1))
$(eval $(call pxo_top_test,top_dmrs_release_order,222,+test=top_dmrs_release_order))
