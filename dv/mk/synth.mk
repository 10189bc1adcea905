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

# Modules synthesized on their own and linked into their unit, because the unit flattened
# whole takes too long in abc. Each is mapped once however often the unit uses it.
SYNTH_PARTS_pxo_mmse := pxo_mmse_lane pxo_mmse_post
SYNTH_PARTS := $(foreach unit,$(SYNTH_UNITS),$(SYNTH_PARTS_$(unit)))
synth_netlists = $(foreach name,$(SYNTH_PARTS_$(1)) $(1),$(SYNTH)/$(name)/$(name).v)

# Units and parts mapped without the SAT sweeps of the default abc script, because on their
# multipliers the sweeps alone ran past an hour
SYNTH_ABC_QUICK ?= pxo_eq pxo_mmse pxo_mmse_lane pxo_mmse_post

# Units that take gigabytes in Yosys, run one at a time beside the smaller ones
SYNTH_LARGE_UNITS ?= pxo_chest

# Units started first because they take longest
SYNTH_SLOW ?= pxo_chest pxo_eq pxo_mmse pxo_pss
SYNTH_ORDER := $(filter $(SYNTH_SLOW),$(SYNTH_UNITS)) $(filter-out $(SYNTH_SLOW),$(SYNTH_UNITS))

# Memory cap of one Yosys process in KiB, so that a run that grows too large fails alone
SYNTH_MEM_KB ?= 10000000

SYNTH_ENV = TMPDIR=/tmp PXO_MACRO_LIBS="$(MACRO_LIBS)" PXO_LIB_DIR=$(SYNTH_LIB_DIR)

# Synthesize: name, top module, file lists, black boxes
define pxo_synth
$(SYNTH)/$(1)/$(2).v: $(call pxo_flist,$(3)) syn/synth.tcl
	@[ -n "$(MACRO_LIBS)" ] || { echo "synth $(1): no macro views under $(ASAP7_DIR)"; exit 1; }
	@echo "synth $(1): yosys, log in $(SYNTH)/$(1)/synth.log"
	@rm -rf $(SYNTH)/$(1)
	@mkdir -p $(SYNTH)/$(1) $(SYNTH_LIB_DIR)
	@ulimit -v $(SYNTH_MEM_KB); $(SYNTH_ENV) PXO_TOP=$(2) PXO_FLISTS="$(3)" PXO_BLACK_BOXES="$(4)" \
	  PXO_ASAP7=$(ASAP7_DIR) PXO_OUT=$(SYNTH)/$(1) PXO_ABC_QUICK=$(filter $(1),$(SYNTH_ABC_QUICK)) \
	  $(if $(filter $(1),$(SYNTH_LARGE_UNITS)),flock $(SYNTH)/.large) \
	  /usr/bin/time -f "%e s %M KiB" -o $(SYNTH)/$(1)/usage.txt \
	  $(YOSYS) -q -l $(SYNTH)/$(1)/synth.log -c syn/synth.tcl > /dev/null \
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

# Units alone, each with its parts as black boxes, and the parts
unit_flists = rtl/common/common.f rtl/$(1:pxo_%=%)/$(1:pxo_%=%).f
$(foreach unit,$(SYNTH_UNITS),$(eval $(call pxo_synth,$(unit),$(unit),\
  $(call unit_flists,$(unit)),$(SYNTH_PARTS_$(unit)))))
$(foreach unit,$(SYNTH_UNITS),$(foreach part,$(SYNTH_PARTS_$(unit)),\
  $(eval $(call pxo_synth,$(part),$(part),$(call unit_flists,$(unit)),))))
$(foreach unit,$(SYNTH_UNITS),$(eval $(call pxo_sta,$(unit),$(unit),$(call synth_netlists,$(unit)))))

# Top-level glue with the units as black boxes, timed together with the unit netlists
$(eval $(call pxo_synth,$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH_TOP_F),$(SYNTH_UNITS)))
$(eval $(call pxo_sta,$(SYNTH_TOP),$(SYNTH_TOP),$(SYNTH)/$(SYNTH_TOP)/$(SYNTH_TOP).v \
  $(foreach unit,$(SYNTH_UNITS),$(call synth_netlists,$(unit)))))

.PHONY: synth $(addprefix synth-,$(SYNTH_UNITS) $(SYNTH_TOP))
$(addprefix synth-,$(SYNTH_UNITS)): synth-%: $(SYNTH)/%/sta.txt
	@syn/summary $(SYNTH) $(addprefix +,$(SYNTH_PARTS_$*)) $*

# The top level counts the unit netlists, so its table lists every unit
synth_summary_units = $(foreach unit,$(SYNTH_UNITS),$(addprefix +,$(SYNTH_PARTS_$(unit))) $(unit))
synth-$(SYNTH_TOP): $(SYNTH)/$(SYNTH_TOP)/sta.txt
	@syn/summary $(SYNTH) $(synth_summary_units) $(SYNTH_TOP)

# Every unit in parallel, then the top level, then one table
synth:
	@echo "synth: units $(strip $(SYNTH_ORDER)), $(SYNTH_JOBS) at a time"
	@mkdir -p $(SYNTH); start=$$(date +%s); \
	$(MAKE) --no-print-directory -s -k -j $(SYNTH_JOBS) \
	  $(foreach unit,$(SYNTH_ORDER) $(SYNTH_TOP),$(SYNTH)/$(unit)/sta.txt); \
	echo "synth: runs ended after $$(( $$(date +%s) - start )) s" | tee $(SYNTH)/elapsed.txt
	@syn/summary $(SYNTH) $(synth_summary_units) $(SYNTH_TOP)
