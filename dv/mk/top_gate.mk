# Top-level tests with one unit replaced by its synthesized netlist

GATE_TOP_TESTS :=
GATE_CELL_LIBS = $(sort $(wildcard $(BUILD)/synth/lib/asap7sc7p5t_*.lib))

# The end-to-end case that every unit's netlist runs: four layers of 256QAM against the model
GATE_E2E_CASE := top_e2e_4l
GATE_E2E_SEED := 407

# Units in the order their runs start, smallest netlist first
GATE_E2E_UNITS ?= pxo_dmrs pxo_fram pxo_ctl pxo_ingress pxo_reb pxo_trk pxo_sss pxo_fft \
  pxo_eq pxo_pss pxo_chest pxo_mmse

# The generated C++ of a netlist is compiled without optimization, which builds several times
# faster and costs run time that these short tests can spare
GATE_TOP_OPT ?= -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

# RTL of the shipped build without the unit's top module and the unit's checkers, whose
# signals are gone from the netlist
gate_top_rtl = $(filter-out rtl/$(1:pxo_%=%)/$(1).sv,$(filter %.sv,$(call pxo_flist,rtl/pxo_top.f))) \
  dv/gate/pxo_gate_vlt_macros.sv \
  $(filter-out $(call pxo_flist,rtl/$(1:pxo_%=%)/$(1:pxo_%=%)_chk.f),$(filter %.sv,$(call pxo_flist,rtl/pxo_top_chk.f)))

# Turn a unit's mapped netlists, with its parts, into one module of generic gates and flops
# that Verilator can build, and the testbench around it, without coverage counters.
# PXO_GATE_NETLIST_<unit> lets a test leave out what it reads inside the replaced unit.
define pxo_gate_top_build
$(GATE)/$(1)/$(1)_generic.v: $(call synth_netlists,$(1)) dv/gate/pxo_gate_generic.tcl
	@[ -n "$$(GATE_CELL_LIBS)" ] || { echo "gate $(1): no cell views in $(BUILD)/synth/lib"; exit 1; }
	@echo "gate $(1): yosys, generic netlist for Verilator"
	@mkdir -p $(GATE)/$(1)
	@TMPDIR=/tmp PXO_TOP=$(1) PXO_NETLISTS="$(call synth_netlists,$(1))" PXO_OUT=$$@ \
	  PXO_CELL_LIBS="$$(GATE_CELL_LIBS)" PXO_MACRO_LIBS="$(MACRO_LIBS)" \
	  $(YOSYS) -q -l $(GATE)/$(1)/generic.log -c dv/gate/pxo_gate_generic.tcl > /dev/null \
	  || { echo "gate $(1): yosys failed, see $(GATE)/$(1)/generic.log"; exit 1; }
	@echo "gate $(1): $$$$(awk '$$$$2 == "cells" { print $$$$1; exit }' $$@.stat) generic cells"

$(call pxo_verilate,top_tb_gate_$(1:pxo_%=%),pxo_top_tests,dv/tb/pxo_tb.f dv/tests/top_tests.f,\
  $(TOP_TB_FLAGS) $(GATE_TOP_OPT) -DPXO_GATE_NETLIST_$(1:pxo_%=%) dv/gate/pxo_gate.vlt \
  $(call gate_top_rtl,$(1)) $(GATE)/$(1)/$(1)_generic.v)
$(BUILD)/top_tb_gate_$(1:pxo_%=%)/obj_dir/sim: $(call gate_top_rtl,$(1)) \
  $(GATE)/$(1)/$(1)_generic.v dv/gate/pxo_gate.vlt

# Run the end-to-end case with the seed and expectations of its RTL run
.PHONY: gate-e2e-$(1)
gate-e2e-$(1): $(BUILD)/top_tb_gate_$(1:pxo_%=%)/obj_dir/sim $(BUILD)/$(GATE_E2E_CASE)/case/.made
	@echo "run gate_e2e_$(1): $(GATE_E2E_CASE) with the $(1) netlist, seed $(GATE_E2E_SEED)"
	@mkdir -p $(BUILD)/gate_e2e_$(1)
	@dv/scripts/run_test gate_e2e_$(1) $(GATE_TIMEOUT) $(RESULTS) -- \
	  $(BUILD)/top_tb_gate_$(1:pxo_%=%)/obj_dir/sim +verilator+seed+$(GATE_E2E_SEED) $(RUN_FLAGS) \
	  +seed=$(GATE_E2E_SEED) +test=top_case +name=gate_e2e_$(1) \
	  +case=$(BUILD)/$(GATE_E2E_CASE)/case +dump=$(BUILD)/gate_e2e_$(1)
endef
COV_PLAIN_BUILDS += $(foreach unit,$(SYNTH_UNITS),top_tb_gate_$(unit:pxo_%=%))
$(foreach unit,$(SYNTH_UNITS),$(eval $(call pxo_gate_top_build,$(unit))))

# The units' parts, which the reset check links with the unit netlist
$(foreach unit,$(SYNTH_UNITS),$(eval $(GATE)/$(unit)/sim.vvp: \
  $(filter-out $(SYNTH)/$(unit)/$(unit).v,$(call synth_netlists,$(unit)))))

# Stubs of every unit, from the ports that the RTL gives, for the reset check of the glue
GATE_LINK_pxo_top := $(GATE)/pxo_top/pxo_top_stubs.v
$(GATE_LINK_pxo_top): $(call gate_netlist,pxo_top) $(call pxo_flist,$(SYNTH_TOP_F)) \
  dv/gate/pxo_gate_ports.tcl dv/gate/pxo_gate_stub.awk
	@echo "gate pxo_top: yosys, ports of $(words $(SYNTH_UNITS)) units for their stubs"
	@mkdir -p $(@D)
	@TMPDIR=/tmp PXO_UNITS="$(SYNTH_UNITS)" PXO_FLISTS="$(SYNTH_TOP_F)" PXO_MACRO_LIBS="$(MACRO_LIBS)" \
	  PXO_OUT=$(GATE)/pxo_top/pxo_top_units.v $(YOSYS) -q -l $(GATE)/pxo_top/ports.log \
	  -c dv/gate/pxo_gate_ports.tcl > /dev/null \
	  || { echo "gate pxo_top: yosys failed, see $(GATE)/pxo_top/ports.log"; exit 1; }
	@awk -v units="$(SYNTH_UNITS)" -f dv/gate/pxo_gate_stub.awk $< $(GATE)/pxo_top/pxo_top_units.v > $@
	@[ "$$(grep -c '^module ' $@)" = $(words $(SYNTH_UNITS)) ] \
	  || { echo "gate pxo_top: stubs for $$(grep -c '^module ' $@) of $(words $(SYNTH_UNITS)) units"; exit 1; }
$(GATE)/pxo_top/sim.vvp: $(GATE_LINK_pxo_top)

# Run a control test with pxo_ctl's netlist, with the seed and expectations of its RTL run
define pxo_gate_top_test
GATE_TOP_TESTS += $(1)
.PHONY: gate-$(1)
gate-$(1): $(BUILD)/top_tb_gate_ctl/obj_dir/sim
	@echo "run gate_$(1): pxo_ctl netlist, seed $(2)"
	@mkdir -p $(BUILD)/gate_$(1)
	@dv/scripts/run_test gate_$(1) $(TEST_TIMEOUT) $(RESULTS) -- \
	  $(BUILD)/top_tb_gate_ctl/obj_dir/sim +verilator+seed+$(2) $(RUN_FLAGS) +seed=$(2) +test=$(1) +name=gate_$(1)
endef
$(eval $(call pxo_gate_top_test,top_regs,201))
$(eval $(call pxo_gate_top_test,top_queue,203))
$(eval $(call pxo_gate_top_test,top_dispatch,204))
$(eval $(call pxo_gate_top_test,top_inflight,205))
$(eval $(call pxo_gate_top_test,top_axi_err,206))
$(eval $(call pxo_gate_top_test,top_irq,208))
$(eval $(call pxo_gate_top_test,top_soft_reset,209))
$(eval $(call pxo_gate_top_test,top_hard_reset,210))

.PHONY: gate-top gate-e2e
gate-top: $(addprefix gate-,$(GATE_TOP_TESTS))
	@echo "gate-top: $(words $(GATE_TOP_TESTS)) top-level tests pass with the pxo_ctl netlist"

# Run the end-to-end case once per unit, one after the other, because each build is large
gate-e2e:
	@for unit in $(GATE_E2E_UNITS); do \
	  $(MAKE) --no-print-directory gate-e2e-$$unit || true; done; \
	dv/scripts/test_summary $(RESULTS) $(KNOWN_FAILURES) $(addprefix gate_e2e_,$(GATE_E2E_UNITS))
