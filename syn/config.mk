export PLATFORM            = asap7
export DESIGN_NAME         = $(SFEC_TOP)
export DESIGN_NICKNAME     = $(SFEC_NAME)
export VERILOG_FILES       = $(shell cat $(SFEC_FILES))
export VERILOG_TOP_PARAMS  = $(SFEC_PARAMS)
export SDC_FILE            = $(SFEC_ROOT)/syn/constraint.sdc

export SYNTH_HDL_FRONTEND  = slang
export SYNTH_ARGS          = -noabc
export SYNTH_SLANG_ARGS    = --allow-toplevel-iface-ports
export SYNTH_HIERARCHICAL  = 1
export SYNTH_CANONICALIZE_TCL = $(SFEC_ROOT)/syn/roms.tcl
export ADDER_MAP_FILE      =

export SFEC_MACROS         = fakeram7_256x256 fakeram7_64x256 fakeram7_128x64 fakeram7_2048x39 \
                             fakeram7_256x32 fakeram7_256x34 fakeram7_64x21 fakeram7_64x25 \
                             fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS     = $(foreach m,$(SFEC_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS     = $(foreach m,$(SFEC_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)

export CORNER              = WC
export CORNERS             = WC BC
export WC_LIB_FILES        = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES        = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold is repaired to 5 ps over zero on every endpoint, because detailed routing took about
# 1 ps from flop-to-flop paths that the repair on global-route parasitics had left at zero
# (four endpoints of sfec_host at BC). The corner check after routing is at zero.
export HOLD_SLACK_MARGIN   = 5
export HOLD_BUFFER_PERCENT ?= 60
export PRE_CTS_TCL         = $(SFEC_ROOT)/syn/hold_buffers.tcl
export PRE_GLOBAL_ROUTE_TCL = $(SFEC_ROOT)/syn/hold_buffers.tcl

export CORE_UTILIZATION    = 40
export PLACE_DENSITY       = 0.55
export MACRO_PLACE_HALO    = 2 2
# The interface ports of a unit outnumber the pin positions at the default spacing of
# two tracks (sfec_host has 5,490 ports on a 410 um die edge), so pins may take every track.
export PLACE_PINS_ARGS     = -min_distance 1 -min_distance_in_tracks
export PRE_IO_PLACEMENT_TCL = $(SFEC_ROOT)/syn/clock_pin.tcl
export GDS_ALLOW_EMPTY     = fake.*
