# ---------------------------------------------------------------------------
# config.mk  OpenROAD-flow-scripts settings for wgx_dsa on ASAP7
# ---------------------------------------------------------------------------

WGX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

export DESIGN_NAME        ?= wgx_dsa
export DESIGN_NICKNAME    ?= $(DESIGN_NAME)
export PLATFORM            = asap7

export VERILOG_FILES       = $(shell $(WGX_ROOT)/tools/flatten_f.sh $(WGX_ROOT) rtl/wgx_dsa.f)
export SDC_FILE            = $(WGX_ROOT)/syn/wgx_dsa.sdc
export SYNTH_HDL_FRONTEND  = slang

# The layout starts from the netlist of make synth, never from a netlist of
# the flow's own synthesis.
export SYNTH_NETLIST_FILES ?= $(WGX_ROOT)/build/synth/$(DESIGN_NAME)/$(DESIGN_NAME).v

# Macros
export ADDITIONAL_LEFS     = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
                             $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS     = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
                             $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
export MACRO_PLACE_HALO    = 2 2
export GDS_ALLOW_EMPTY     = fake.*
export PRE_GLOBAL_ROUTE_TCL ?= $(WGX_ROOT)/syn/macro_pins.tcl

# Corners
export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION   ?= 40
export CORE_ASPECT_RATIO  ?= 1
export PLACE_DENSITY      ?= 0.60

# Units with many ports
# These units have more pins than a die at 40 % has places for along its
# edge (over 2,600 in wgx_csr, 1,491 in wgx_stream and 6,324 in
# wgx_cmd_ctrl), so their cores are made larger.
ifeq ($(DESIGN_NAME),wgx_csr)
export CORE_UTILIZATION    = 20
endif
ifeq ($(DESIGN_NAME),wgx_stream)
export CORE_UTILIZATION    = 30
endif

# The pins of wgx_cmd_ctrl take every track, because on every second track
# they need a core at 7 %, whose clock tree left 3,183 hold violations of up
# to 270 ps. At 25 % nearly every register still misses hold after the clock
# tree, by up to 170 ps at the ports, and the repair needs more than 60 % of
# the design in new buffers.
ifeq ($(DESIGN_NAME),wgx_cmd_ctrl)
export CORE_UTILIZATION    = 25
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export HOLD_BUFFER_PERCENT = 100
endif

# The register files of these units are set between the tracks of M5 after
# they are placed, with M5 kept off their pins, so that the router enters
# the pins on M4.
ifneq ($(filter $(DESIGN_NAME),wgx_histo wgx_averager),)
export POST_MACRO_PLACE_TCL = $(WGX_ROOT)/syn/macro_pin_tracks.tcl
endif

# Whole instance
# The 56 macros of the whole instance are kept at least 10 um apart, and the
# core is grown for the room that these halos take.
ifeq ($(DESIGN_NAME),wgx_dsa)
export MACRO_PLACE_HALO    = 10 10
export CORE_UTILIZATION    = 35
endif

# Timing repair
# The reset register reaches every control register through one unbuffered
# net until placement builds its tree, so the floorplan step only removes the
# buffers of synthesis and leaves the repair to the steps after placement.
export REMOVE_ABC_BUFFERS ?= 1

# Hold
# Hold is repaired with a small margin, because extraction after routing
# moves the slack of short paths by a few picoseconds.
export HOLD_SLACK_MARGIN  ?= 10
export HOLD_BUFFER_PERCENT ?= 60
# The step after the clock tree repairs timing in post_cts.tcl, once the
# port clock carries the insertion delay of the tree.
export SKIP_CTS_REPAIR_TIMING = 1
export POST_CTS_TCL       ?= $(WGX_ROOT)/syn/post_cts.tcl
export POST_DETAIL_ROUTE_TCL ?= $(WGX_ROOT)/syn/post_route.tcl
