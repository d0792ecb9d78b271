# =============================================================================
# config.mk : layout settings for OpenROAD-flow-scripts on ASAP7
# =============================================================================

# The caller sets PNR_RUN (the run name), PNR_TOP (the module laid out),
# PNR_NETLIST (the synthesized netlist), PNR_MACROS (register-file macros
# of the run, empty for none), PNR_SDC (the constraints, the engine's when
# empty), and for a unit with many ports PNR_UTILIZATION (the core
# utilization in percent, 45 when empty), PNR_PIN_TRACKS (the pin pitch
# in tracks) and PNR_USEFUL_SKEW (below).
PNR_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_RUN)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(or $(PNR_SDC),$(PNR_DIR)../crn.sdc)

# -----------------------------------------------------------------------------
# Corners
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(PNR_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# -----------------------------------------------------------------------------
# Floorplan and placement
# -----------------------------------------------------------------------------
export CORE_UTILIZATION  = $(or $(PNR_UTILIZATION),45)
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = 0.60

# A unit with thousands of ports is laid out on a die sized for its pins,
# with a pin on every track of the edge layers.
ifneq ($(PNR_PIN_TRACKS),)
export PLACE_PINS_ARGS = -min_distance $(PNR_PIN_TRACKS) -min_distance_in_tracks
endif

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Timing repair
# -----------------------------------------------------------------------------
# Hold is repaired at the fast corner with a small margin, because the ports
# have a minimum delay of zero.
export HOLD_SLACK_MARGIN  = 5
export SETUP_SLACK_MARGIN = 5

# The scheduler units repair hold once more after the clock tree, with a
# higher buffer cap, because all of their many inputs have a minimum delay
# of zero.
ifneq ($(filter sched_%,$(PNR_RUN)),)
export POST_CTS_TCL = $(PNR_DIR)hold_repair.tcl
endif

# A run with PNR_USEFUL_SKEW lets the clock tree spend up to that skew on
# data paths, in time units or as a share of the period. The first two
# options are the flow's own.
ifneq ($(PNR_USEFUL_SKEW),)
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -useful_skew $(PNR_USEFUL_SKEW)
endif

# Per-corner slack, unrouted nets and run figures after the final report
export POST_FINAL_REPORT_TCL = $(PNR_DIR)final_figures.tcl
