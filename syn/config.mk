# OpenROAD flow configuration for ASAP7

PXO_ROOT ?= $(abspath $(dir $(DESIGN_CONFIG))/..)

# Unit and its file lists, set by make pnr PNR_UNIT=<unit>
ifeq ($(strip $(PXO_PNR_TOP)),)
$(error config.mk: no unit given, run make pnr PNR_UNIT=<unit> from the repository)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PXO_PNR_TOP)
export DESIGN_NICKNAME = $(PXO_PNR_TOP)

# Sources from the shipped file list, read by the slang front end
export VERILOG_FILES = $(addprefix $(PXO_ROOT)/,$(filter %.sv,$(shell cd $(PXO_ROOT) && dv/scripts/flist $(PXO_PNR_F))))
export SDC_FILE = $(PXO_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Memory macros behind pxo_ram_sp and pxo_rf_1r1w
export ADDITIONAL_LEFS = $(wildcard $(FLOW_HOME)/platforms/asap7/lef/fakeram*.lef $(FLOW_HOME)/platforms/asap7/lef/fakeregfile*.lef)
export ADDITIONAL_LIBS = $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeram*.lib $(FLOW_HOME)/platforms/asap7/lib/NLDM/fakeregfile*.lib)
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Slow and fast corners, macros included in each
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Let constant tables through the memory check. The sine and cosine table of
# pxo_sincos_rom (1,024 words) is read as a ROM and is mapped to logic, as in make
# synth. Writable arrays over 4,096 bits are macros behind the RAM wrappers.
export SYNTH_MEMORY_MAX_BITS = 32768

# Keep adders as the generic mapping gives them
export ADDER_MAP_FILE :=

# Repair hold past the edge jitter that the SDC allows for
# Hold is repaired on estimated wires after the clock tree and after global
# routing, and detailed routing changes the wires again, so the repair aims 20 ps
# above the SDC's allowance instead of at it.
export HOLD_SLACK_MARGIN = 20

# Floorplan and placement
export CORE_UTILIZATION ?= 25
export PLACE_DENSITY ?= 0.55

# Size the die of pxo_dmrs for its pins
# Its ports carry wide tables (5,684 pins). Pins one track apart fit a die at 25%,
# but the router then left the clock net too close to two of them on M4, so the
# pins keep the default spacing of two tracks and the die is grown to hold them.
ifeq ($(PXO_PNR_TOP),pxo_dmrs)
export CORE_UTILIZATION = 12
endif

# Report the slack of each corner after the final report
export POST_FINAL_REPORT_TCL = $(PXO_ROOT)/syn/pnr_corners.tcl
