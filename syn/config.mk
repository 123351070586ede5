# Zander-CI OpenROAD flow configuration

ZCI_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM    = asap7
export DESIGN_NAME ?= zci_top

# Read the RTL file list
ZCI_FILE_LIST ?= $(ZCI_ROOT)/rtl/zci.f

export VERILOG_FILES = $(addprefix $(ZCI_ROOT)/,$(shell sed -e 's://.*$$::' $(ZCI_FILE_LIST)))
export SDC_FILE      = $(ZCI_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang

# Skip FSM extraction and SAT resource sharing because both run for tens of
# minutes on the tracker without finishing. The RTL state encoding is kept.
export SYNTH_ARGS = -noabc -nofsm -noshare

# Keep the units and tracker entries through flattening, so that ABC maps one
# module at a time, because on the flat netlist it runs for hours. The flow's
# hierarchical mode is not used, because its first pass extracts FSMs and
# shares resources whatever SYNTH_ARGS says.
export SYNTH_CANONICALIZE_TCL = $(ZCI_ROOT)/syn/keep.tcl

# Give ABC the clock period because the flow does not read it from the SDC
export ABC_CLOCK_PERIOD_IN_PS = 2222

# Add the RAM macros
ZCI_MACROS = fakeram7_2048x39 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach m,$(ZCI_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(ZCI_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

# Select the corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Set the macro and layout options
export GDS_ALLOW_EMPTY  = fake.*
export ADDER_MAP_FILE  :=
export MACRO_PLACE_HALO = 2 2
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY    ?= 0.55

# Add the layout settings, then those of a unit that needs its own
include $(ZCI_ROOT)/syn/layout/common.mk
-include $(ZCI_ROOT)/syn/layout/$(DESIGN_NAME).mk
