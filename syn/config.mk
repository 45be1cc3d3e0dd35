export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)

# repository root, from the location of this file
KMR_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)
KMR_LIST := $(KMR_ROOT)/rtl/$(DESIGN_NAME).f

# entries of the unit's list with nested -f lists opened in place and repeats dropped, leaving out
# the simulation models of the macros
KMR_ENTRIES := $(shell cd $(KMR_ROOT) && open_list() { while read -r entry list; do \
  if [ "$$entry" != -f ]; then echo "$$entry"; elif [ "$$list" != rtl/macros.f ]; then open_list <"$$list"; fi; \
  done; } && open_list <$(KMR_LIST) | awk 'NF && !seen[$$0]++')

export VERILOG_FILES = $(addprefix $(KMR_ROOT)/,$(filter-out +incdir+%,$(KMR_ENTRIES)))
export VERILOG_INCLUDE_DIRS = $(patsubst +incdir+%,$(KMR_ROOT)/%,$(filter +incdir+%,$(KMR_ENTRIES)))
export SDC_FILE = $(KMR_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =

# The lookup path and the units that contain it are mapped module by module. Flattened, the lookup
# path gives ABC one net of about 400,000 gates, on which ABC ran for more than half an hour without
# finishing.
ifneq ($(filter $(DESIGN_NAME),kmr_sf_lookup kmr_engine kmr_slice kmr_top),)
export SYNTH_HIERARCHICAL = 1
endif

# every macro that the ram wrappers can place, black boxes given by their lef and liberty
KMR_MACROS := $(basename $(notdir $(shell cat $(KMR_ROOT)/rtl/macros.f)))
export ADDITIONAL_LEFS = $(foreach macro,$(KMR_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(KMR_MACROS),$(LIB_DIR)/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# the macro liberty files have a single corner, so they serve both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# The units have thousands of port bits (5,142 pins in kmr_mem). Pins are placed one track apart on
# M4 and M5, so that the core can be sized for its cells. At the default of two tracks, kmr_mem would
# need a core at 25% utilization or less.
export CORE_UTILIZATION ?= 40
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
export CORE_ASPECT_RATIO ?= 1
export CORE_MARGIN ?= 2
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 2 2

# hold is repaired with a margin, because the routed wires change it after the last repair
export HOLD_SLACK_MARGIN ?= 10

# The detailed router keeps every worker of a batch until the batch ends, so its memory follows the
# core area more than the thread count: kmr_ras peaked at 5.9 GB on a 97 um core and at 4.5 GB on a
# 70 um one, both on two threads. A larger NUM_CORES can be given on the command line.
export NUM_CORES ?= 2

# the reset is constrained once placement has buffered it
export PRE_CTS_TCL = $(KMR_ROOT)/syn/reset.tcl
