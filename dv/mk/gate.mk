# Gate-level reset checks of unit netlists in Icarus

GATE := $(BUILD)/gate
IVERILOG ?= iverilog
VVP ?= vvp
GATE_UNITS ?= pxo_ctl pxo_dmrs pxo_ingress pxo_fram pxo_eq pxo_fft pxo_reb pxo_sss pxo_trk pxo_pss \
  pxo_chest pxo_mmse pxo_top
GATE_TIMEOUT ?= 1800
GATE_CELLS := $(sort $(wildcard $(ASAP7_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))
GATE_MODELS := dv/gate/pxo_gate_macros.v

# Constants of pxo_pkg that the testbenches need to split the struct ports
pkg_constant = $(shell sed -n 's/^ *localparam int unsigned $(1) = \([0-9]*\);.*/\1/p' \
  rtl/common/pxo_pkg.sv)
GATE_CONSTANTS := INFLIGHT_DEPTH=$(call pkg_constant,INFLIGHT_DEPTH) \
  N_WIN=$(call pkg_constant,N_WIN) N_SYM=$(call pkg_constant,N_SYM) \
  N_REB_OVERRUN=$(call pkg_constant,N_REB_OVERRUN)

# Netlist of a unit, which you can point at a copy with GATE_NETLIST_<unit>, and the netlists
# that it links: the parts that make synth maps alone, and for the glue of pxo_top, stubs of
# the units (GATE_LINK_pxo_top, from dv/mk/top_gate.mk)
gate_netlist = $(or $(GATE_NETLIST_$(1)),$(BUILD)/synth/$(1)/$(1).v)
gate_links = $(filter-out $(BUILD)/synth/$(1)/$(1).v,$(call synth_netlists,$(1))) $(GATE_LINK_$(1))

# Build and run one unit: unit name
define pxo_gate
$(GATE)/$(1)/sim.vvp: $(call gate_netlist,$(1)) dv/gate/$(1)_gate_tb.sv dv/gate/pxo_gate_tb.svh \
  $(GATE_MODELS) | $(RESULTS)
	@[ -n "$(GATE_CELLS)" ] || { echo "gate $(1): no cell models under $(ASAP7_DIR)/verilog"; exit 1; }
	@[ "$$$$(grep -c '^module ' $$<)" = 1 ] || { echo "gate $(1): netlist must hold one module"; exit 1; }
	@echo "gate $(1): icarus, netlist $$<"
	@mkdir -p $(GATE)/$(1)
	@awk '/^  (input|output) /{ name = $$$$NF; sub(/;$$$$/, "", name); width = 1; \
	  if ($$$$2 ~ /^\[/) { split($$$$2, range, /[\[:]/); width = range[2] + 1 } \
	  print "`define PXO_W_" name " " width }' $$< > $(GATE)/$(1)/$(1)_ports.vh
	@$(IVERILOG) -g2012 -o $$@ -s $(1)_gate_tb -I dv/gate -I $(GATE)/$(1) \
	  $(addprefix -P$(1)_gate_tb.,$(GATE_CONSTANTS)) $(GATE_CELLS) $(GATE_MODELS) $$< \
	  $$(call gate_links,$(1)) \
	  dv/gate/$(1)_gate_tb.sv > $(GATE)/$(1)/build.log 2>&1 \
	  || { grep -v "sorry: ifnone" $(GATE)/$(1)/build.log; echo "gate $(1): build failed"; exit 1; }

.PHONY: gate-$(1)
gate-$(1): $(GATE)/$(1)/sim.vvp
	@echo "run gate_$(1): reset from unknown state"
	@dv/scripts/run_test gate_$(1) $(GATE_TIMEOUT) $(RESULTS) -- $(VVP) -n $(GATE)/$(1)/sim.vvp
endef

$(foreach unit,$(GATE_UNITS),$(eval $(call pxo_gate,$(unit))))

.PHONY: gate
gate: $(addprefix gate-,$(GATE_UNITS))
	@echo "gate: $(words $(GATE_UNITS)) unit netlists leave reset with every control output known"
