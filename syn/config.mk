# Uppsala-DTE reduced-size layout on ASAP7

# Locate the repository from this file
UD_SYN_DIR := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
UD_ROOT := $(patsubst %/,%,$(dir $(UD_SYN_DIR)))

# Name the design
export PLATFORM = asap7
export DESIGN_NAME = ud_top
export DESIGN_NICKNAME = ud_top_reduced

# Expand the file lists, whose paths are relative to the repository
export VERILOG_FILES := $(addprefix $(UD_ROOT)/,$(shell cd $(UD_ROOT) && \
  awk '/^-f / { while ((getline line < $$2) > 0) print line; next } { print }' rtl/ud.f))
export VERILOG_DEFINES = -D UD_REDUCED -D UD_RAM_MACROS
export SDC_FILE = $(UD_SYN_DIR)/ud.sdc

# Synthesize with slang and without the adder map
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# Time at the slow corner and check hold at the fast one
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
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
