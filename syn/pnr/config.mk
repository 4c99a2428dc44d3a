PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export VERILOG_FILES = $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PNR_DIR)/constraint.sdc

# corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros, taken from the netlist so that only units that hold them list them
PNR_MACROS := $(sort $(shell grep -ohw 'fake\(ram\|regfile\)[0-9a-z_]*' $(SYNTH_NETLIST_FILES) 2>/dev/null))
ifneq ($(PNR_MACROS),)
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
endif
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# floorplan and placement
# The reset synchronizer holds two registers, so it gets a fixed die, because one sized by
# utilization is too narrow for the power straps.
ifeq ($(UNIT),mel_rst_sync)
export DIE_AREA = 0 0 16 16
export CORE_AREA = 2 2 14 14
else ifeq ($(UNIT),mel_array)
# The array stand-in has 19,094 port bits, which need 917 um of die edge, so its die is set by
# its pins rather than by utilization.
export DIE_AREA = 0 0 250 250
export CORE_AREA = 2 2 248 248
else ifeq ($(UNIT),mel_fmap)
# The 448 register file macros of mel_fmap overflowed global routing by far at 40%, so the unit
# gets a larger die for the same logic.
export CORE_UTILIZATION ?= 25
else
export CORE_UTILIZATION ?= 40
endif
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# Pins take every track, because the control units have over 1,500 pins on a small die.
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# repair
export TNS_END_PERCENT = 100

# The clean units route in at most 7 iterations, so the router stops at 20 rather than 64 to end
# a unit that will not route within half an hour.
export DETAILED_ROUTE_END_ITERATION = 20

# Hold is repaired to 5 ps rather than 0, because the slack after extraction at BC can come out
# up to 2 ps below the estimate that repair works from. On the large die of mel_fmap the estimate
# after global routing comes out up to 14 ps above the extracted hold slack at BC, so its margin
# is 20 ps. On mel_norm it came out 7 ps above and on mel_array 10 ps, so their margin is 15 ps.
ifeq ($(UNIT),mel_fmap)
export HOLD_SLACK_MARGIN = 20
else ifneq ($(filter $(UNIT),mel_norm mel_array),)
export HOLD_SLACK_MARGIN = 15
else
export HOLD_SLACK_MARGIN = 5
endif

# Hold repair on the global routes comes after the flow's last design repair, so the hook
# repairs slew and capacitance once more and mends any hold that this takes back.
export POST_GLOBAL_ROUTE_TCL = $(PNR_DIR)/grt_repair.tcl

# With its lanes as stand-ins, mel_fmap is mostly register file macros on a 672 um die, and wires
# of up to 465 um to the operand RAMs of its stream came out of routing with up to 46% more slew
# than the estimate on the global routes. Its repair there buffers every wire past 250 um.
ifeq ($(UNIT),mel_fmap)
export MAX_WIRE_LENGTH = 250
endif

# per-corner figures and the routing check for the report check
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/corner_report.tcl

