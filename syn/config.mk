# Decoder layout on ASAP7

export DESIGN_NAME = dnd_top
export PLATFORM = asap7

# Netlist and constraints
LAYOUT_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))
export SYNTH_NETLIST_FILES ?= $(LAYOUT_DIR)/../build/synth/dnd_top/dnd_top.v
export SDC_FILE = $(LAYOUT_DIR)/constraints.sdc

# Memory macros
LAYOUT_MACROS = fakeram_256x128 fakeram7_256x32 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LAYOUT_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The platform's fast SIMPLE library is a later release than the slow one, and its XOR, XNOR and half
# adder cells add an unconditional arc beside the two conditional ones of each input. The timer drops
# arcs that the slow model lacks, so the BC corner reads a copy without them, which fast_library.py
# writes after checking that every dropped arc lies within the kept ones.
FAST_SIMPLE_LIB_NAME = asap7sc7p5t_SIMPLE_RVT_FF_nldm_211120.lib.gz
export FAST_SIMPLE_LIB ?= $(WORK_HOME)/fast_lib/asap7sc7p5t_SIMPLE_RVT_FF_nldm.lib
export BC_LIB_FILES = $(filter-out %/$(FAST_SIMPLE_LIB_NAME),$(BC_NLDM_LIB_FILES)) $(FAST_SIMPLE_LIB) \
	$(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export MACRO_PLACE_HALO = 10 2
export PLACE_DENSITY ?= 0.60

# Macro obstructions closed up to the pin edge
export POST_FLOORPLAN_TCL = $(LAYOUT_DIR)/macro_pin_keepout.tcl

# Macro rows of the project's own placement, where MACRO_ROWS is 1; else the macro placer chooses
export MACRO_PLACEMENT_TCL = $(if $(filter 1,$(MACRO_ROWS)),$(LAYOUT_DIR)/macro_rows.tcl)

# Reset tree untimed until the clock tree, and the sign-off figures at the end
export POST_SYNTH_TCL = $(LAYOUT_DIR)/reset_untimed.tcl
export PRE_CTS_TCL = $(LAYOUT_DIR)/reset_release.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff_report.tcl

export NUM_CORES ?= 4
