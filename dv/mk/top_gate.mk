# Top-level tests with pxo_ctl replaced by its synthesized netlist

GATE_TOP_TESTS :=
GATE_CELL_LIBS = $(sort $(wildcard $(BUILD)/synth/lib/asap7sc7p5t_*.lib))

# Turn the mapped netlist into generic gates and flops that Verilator can build
$(GATE)/pxo_ctl/pxo_ctl_generic.v: $(BUILD)/synth/pxo_ctl/pxo_ctl.v dv/gate/pxo_gate_generic.tcl
	@[ -n "$(GATE_CELL_LIBS)" ] || { echo "gate pxo_ctl: no cell views in $(BUILD)/synth/lib"; exit 1; }
	@echo "gate pxo_ctl: yosys, generic netlist for Verilator"
	@mkdir -p $(GATE)/pxo_ctl
	@TMPDIR=/tmp PXO_TOP=pxo_ctl PXO_NETLIST=$< PXO_OUT=$@ PXO_CELL_LIBS="$(GATE_CELL_LIBS)" \
	  PXO_MACRO_LIBS="$(MACRO_LIBS)" $(YOSYS) -q -l $(GATE)/pxo_ctl/generic.log \
	  -c dv/gate/pxo_gate_generic.tcl > /dev/null \
	  || { echo "gate pxo_ctl: yosys failed, see $(GATE)/pxo_ctl/generic.log"; exit 1; }

# The top-level testbench around that netlist, without coverage counters
COV_PLAIN_BUILDS += top_tb_gate_ctl
$(eval $(call pxo_verilate,top_tb_gate_ctl,pxo_top_tests,dv/gate/pxo_top_gate_ctl.f \
  dv/tb/pxo_tb.f dv/tests/top_tests.f,$(TOP_TB_FLAGS) dv/gate/pxo_gate.vlt \
  $(GATE)/pxo_ctl/pxo_ctl_generic.v))
$(BUILD)/top_tb_gate_ctl/obj_dir/sim: $(GATE)/pxo_ctl/pxo_ctl_generic.v dv/gate/pxo_gate.vlt

# Run a control test on it with the seed and expectations of its RTL run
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

.PHONY: gate-top
gate-top: $(addprefix gate-,$(GATE_TOP_TESTS))
	@echo "gate-top: $(words $(GATE_TOP_TESTS)) top-level tests pass with the pxo_ctl netlist"
