# Synthesis and static timing, unit by unit and then the top level

SYNTH := $(BUILD)/synth
SYNTH_LIB_DIR := $(SYNTH)/lib
SYNTH_TOP := pxo_top
SYNTH_TOP_F := rtl/pxo_top.f

# Every folder of rtl/ with its own file list is a unit
SYNTH_DIRS := $(filter-out common top lint,$(notdir $(wildcard rtl/*)))
SYNTH_UNITS := $(foreach dir,$(SYNTH_DIRS),$(if $(wildcard rtl/$(dir)/$(dir).f),pxo_$(dir)))

# Parallel unit runs, at most four Yosys processes on a shared machine
SYNTH_JOBS ?= $(shell n=$$(( $$(nproc) / 2 )); echo $$(( n < 1 ? 1 : n > 4 ? 4 : n )))

SYNTH_ENV = TMPDIR=/tmp PXO_MACRO_LIBS="$(MACRO_LIBS)" PXO_LIB_DIR=$(SYNTH_LIB_DIR)

# Synthesize: name, top module, file lists, black boxes
define pxo_synth
$(SYNTH)/$(1)/$(2).v: $(call pxo_flist,$(3)) syn/synth.tcl
	@[ -n "$(MACRO_LIBS)" ] || { echo "synth $(1): no macro views under $(ASAP7_DIR)"; exit 1; }
	@echo "synth $(1): yosys, log in $(SYNTH)/$(1)/synth.log"
	@rm -rf $(SYNTH)/$(1)
	@mkdir -p $(SYNTH)/$(1) $(SYNTH_LIB_DIR)
	@$(SYNTH_ENV) PXO_TOP=$(2) PXO_FLISTS="$(3)" PXO_BLACK_BOXES="$(4)" PXO_ASAP7=$(ASAP7_DIR) \
	  PXO_OUT=$(SYNTH)/$(1) $(YOSYS) -q -l $(SYNTH)/$(1)/synth.log -c syn/synth.tcl > /dev/null \
	  || { echo "synth $(1): yosys failed, see $(SYNTH)/$(1)/synth.log"; exit 1; }
endef

# Time: name, top module, netlists
define pxo_sta
$(SYNTH)/$(1)/sta.txt: $(3) syn/sta.tcl syn/constraint.sdc
	@echo "synth $(1): sta, paths in $(SYNTH)/$(1)/timing.txt"
	@$(SYNTH_ENV) PXO_TOP=$(2) PXO_OUT=$(SYNTH)/$(1) PXO_NETLISTS="$(3)" \
	  sta -no_init -no_splash -exit syn/sta.tcl > $(SYNTH)/$(1)/sta.log 2>&1 \
	  || { grep -v "^Warning 1212" $(SYNTH)/$(1)/sta.log | tail -n 20; \
	       echo "synth $(1): sta failed, see $(SYNTH)/$(1)/sta.log"; exit 1; }
	@grep -E "^(wns|tns|worst slack|check setup) " $(SYNTH)/$(1)/sta.log > $$@
endef

# Units alone
$(foreach unit,$(SYNTH_UNITS),$(eval $(call pxo_synth,$(unit),$(unit),\
  rtl/common/common.f rtl/$(unit:pxo_%=%)/$(unit:pxo_%=%).f,)))
$(foreach unit,$(SYNTH_UNITS),$(eval $(call pxo_sta,$(unit),$(unit),$(SYNTH)/$(unit)/$(unit).v)))

# Top-level glue with the units as black boxes, timed together with the unit netlists
$(eval $(call pxo_synth,$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH_TOP_F),$(SYNTH_UNITS)))
$(eval $(call pxo_sta,$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH)/$(SYNTH_TOP)/$(SYNTH_TOP).v \
  $(foreach unit,$(SYNTH_UNITS),$(SYNTH)/$(unit)/$(unit).v)))

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_TOP))
$(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_TOP)): synth-%: $(SYNTH)/%/sta.txt
	@syn/summary $(SYNTH) $*

# Every unit in parallel, then the top level, then one table
synth:
	@echo "synth: units $(SYNTH_UNITS), $(SYNTH_JOBS) at a time"
	@$(MAKE) --no-print-directory -s -k -j $(SYNTH_JOBS) \
	  $(foreach unit,$(SYNTH_UNITS) $(SYNTH_TOP),$(SYNTH)/$(unit)/sta.txt) || true
	@syn/summary $(SYNTH) $(SYNTH_UNITS) $(SYNTH_TOP)
