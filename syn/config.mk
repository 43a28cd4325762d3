# Uppsala-DTE layout-size units on ASAP7

# Locate the repository from this file
UD_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
UD_ROOT := $(patsubst %/,%,$(dir $(UD_SYN_DIR)))

# Name the design, one unit at a time (UD_UNIT) because the whole top at the
# layout size is too large to route here
UD_UNIT ?= ud_top
export PLATFORM = asap7
export DESIGN_NAME = $(UD_UNIT)
export DESIGN_NICKNAME = $(UD_UNIT)_layout

# Expand the file lists, whose paths are relative to the repository
export VERILOG_FILES := $(addprefix $(UD_ROOT)/,$(shell cd $(UD_ROOT) && \
  awk '/^-f / { while ((getline line < $$2) > 0) print line; next } { print }' rtl/ud.f))
export VERILOG_DEFINES = -D UD_LAYOUT -D UD_RAM_MACROS
export SDC_FILE = $(UD_SYN_DIR)/ud.sdc

# Time the reset release once the flow has built the reset tree
export UD_RESET_TREE = 1

# Synthesize with slang and without the adder map
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Time setup at the slow corner and hold at the fast one
export CORNER = WC
export CORNERS = WC BC

# Add the RAM macros
UD_MACROS = fakeram_32x46 fakeram_512x8 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(UD_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UD_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export GDS_ALLOW_EMPTY = fake.*

# Size the floorplan
export CORE_UTILIZATION = 35
export CORE_ASPECT_RATIO = 1
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Write the per-corner slack and routing figures that pnr_check.py reads
export POST_FINAL_REPORT_TCL = $(UD_SYN_DIR)/pnr_report.tcl

# Use the platform power grid with finer M5 straps over the macros
export PDN_TCL = $(UD_SYN_DIR)/pdn.tcl

# Repair hold with a 30 ps margin on the units listed. Their outputs come straight from
# flops under a short clock tree, and the fast-corner hold slack of such an output drops
# by more than 10 ps from the repair after global routing to the final timing.
UD_HOLD_MARGIN_UNITS = ud_decide
ifneq ($(filter $(UD_UNIT),$(UD_HOLD_MARGIN_UNITS)),)
export HOLD_SLACK_MARGIN = 30
endif
