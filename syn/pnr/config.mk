# Layout of one unit of Chinon-DMC on ASAP7

# The unit, its netlist and its name come from the calling script
PNR_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)
export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(abspath $(PNR_DIR)/../chn_dmc.sdc)

# Register-file macros of the RAM wrapper, timed at both corners
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_32x46.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef \
                         $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(LIB_DIR)/fakeregfile_32x46.lib \
                         $(LIB_DIR)/fakeregfile_64x64.lib \
                         $(LIB_DIR)/fakeregfile_128x64.lib
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# Keep cells off the macros' pin edges so that their pins can escape
export MACRO_BLOCKAGE_HALO = 5

# Slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan and placement
export CORE_UTILIZATION ?= 35
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60

# The scheduler's global pick, the admission and the return crossbar are wide datapaths with few
# cells, so their pins outnumber the places at every second track around a die sized by
# utilization alone. The admission's harness carries the six ports' write lines and a whole
# queue copy's entries as pins, and takes a larger die as well.
ifneq ($(filter sched admit xbar admit_q_r32 admit_q_r64,$(PNR_UNIT)),)
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
ifeq ($(PNR_UNIT),admit)
export CORE_UTILIZATION = 8
endif
ifneq ($(filter admit_q_r32 admit_q_r64,$(PNR_UNIT)),)
export CORE_UTILIZATION = 25
endif

# Give the small build's die more room, because at 35% the router left violations in the wires
# over the reorder buffer's macros that its rounds no longer reduced
ifeq ($(PNR_UNIT),dmc_small)
export CORE_UTILIZATION = 30
endif

# Repair setup with a margin that the routed wires may take back
export SETUP_SLACK_MARGIN = 50

# Repair hold with a small margin over the fast corner, without the flow's buffer cap
export HOLD_SLACK_MARGIN = 20
export POST_CTS_TCL = $(PNR_DIR)/hold.tcl

# Per-corner timing, unrouted nets and router violations for the sign-off check
export POST_FINAL_REPORT_TCL = $(PNR_DIR)/signoff.tcl
