# ==============================================================================
# config.mk
# OpenROAD-flow-scripts settings for akb_top and its units on ASAP7
# ==============================================================================

export PLATFORM         = asap7
# A unit is laid out by giving its module as DESIGN_NAME
export DESIGN_NAME     ?= akb_top
export DESIGN_NICKNAME ?= akb

SYN_HOME  := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
REPO_HOME := $(patsubst %/,%,$(dir $(SYN_HOME)))

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------

# Expands a file list, nested -f lists included, into repository paths
akb_list_words = $(shell sed -e 's|//.*||' -e 's|^[[:space:]]*-f[[:space:]]*|-f:|' $(REPO_HOME)/$(1))
akb_list_files = $(foreach word,$(call akb_list_words,$(1)), \
                   $(if $(filter -f:%,$(word)), \
                     $(call akb_list_files,$(patsubst -f:%,%,$(word))), \
                     $(if $(filter +%,$(word)),,$(REPO_HOME)/$(word))))

export VERILOG_FILES       := $(strip $(call akb_list_files,rtl/akb.f))

# The flow exports every variable to its shell calls, so the helpers go once
# they have been used.
undefine akb_list_words
undefine akb_list_files

export VERILOG_INCLUDE_DIRS = $(REPO_HOME)/rtl/include
export VERILOG_DEFINES      = -D AKB_ASAP7_CELLS
ifeq ($(DESIGN_NAME),akb_top)
export SDC_FILE             = $(SYN_HOME)/akb_top.sdc
else
export SDC_FILE             = $(SYN_HOME)/akb_unit.sdc
endif

# ----------------------------------------------------------------------------
# Macros and corners
# ----------------------------------------------------------------------------

AKB_MACROS = fakeram_256x64 fakeram7_256x34 fakeregfile_128x64 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(AKB_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(AKB_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------

export SYNTH_HIERARCHICAL = 1
export CORE_UTILIZATION   = 40
export CORE_ASPECT_RATIO  = 1
export CORE_MARGIN        = 2
export PLACE_DENSITY      = 0.60
export MACRO_PLACE_HALO   = 2 2
export GDS_ALLOW_EMPTY    = fake.*

# Seeds of global placement and detailed routing, given at their defaults so
# that the clock arrival rows of the unit constraints hold from run to run
export GLOBAL_PLACEMENT_ARGS = -random_seed 1
export OR_SEED               = 0

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------

# A unit comes as one flat netlist. Its reset input is timed from the clock
# tree on, once placement has buffered the reset nets.
ifneq ($(DESIGN_NAME),akb_top)
export SYNTH_HIERARCHICAL     = 0
export PRE_CTS_TCL            = $(SYN_HOME)/pnr_time_resets.tcl
export POST_FINAL_REPORT_TCL  = $(SYN_HOME)/pnr_final_checks.tcl
export TNS_END_PERCENT        = 100
# Hold repair aims 5 ps past zero. Aimed at zero after global routing, it
# left ends that the detailed routes then put under zero by up to 3.7 ps at
# BC (an input of akb_train by 0.18 ps, one of akb_bfn by 3.66 ps).
export HOLD_SLACK_MARGIN      = 5
endif

# akb_bfn holds 43 register-file macros, whose pins could not be reached
# where the macro placer set them side by side
ifeq ($(DESIGN_NAME),akb_bfn)
export MACRO_PLACEMENT_TCL = $(SYN_HOME)/pnr_macro_columns.tcl
export CORE_UTILIZATION    = 35
endif

# The late clock tree of akb_train needs more hold buffers than the stock
# repair adds after clock tree synthesis
ifeq ($(DESIGN_NAME),akb_train)
export POST_CTS_TCL = $(SYN_HOME)/pnr_hold_repair.tcl
endif

# The detailed routes of akb_train put an input under the 5 ps aim by 5.4 ps
# at BC (-0.37 ps), so its repair aims 8 ps past zero
ifeq ($(DESIGN_NAME),akb_train)
export HOLD_SLACK_MARGIN = 8
endif

# akb_hist takes its port min delays at the start of clock tree synthesis
# (the unit constraints say why). At 40 % its clock tree reached the
# registers some 340 ps after the port at WC, against 70 to 270 ps in the
# units that drive it, and its 9,000 to 16,000 hold buffers cost setup on
# late inputs. A smaller die shortens the tree.
ifeq ($(DESIGN_NAME),akb_hist)
export PRE_CTS_TCL      = $(SYN_HOME)/pnr_hold_from_cts.tcl
export CORE_UTILIZATION = 55
endif

# akb_pipe has more ports than every second track of its border can take
ifeq ($(DESIGN_NAME),akb_pipe)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
