export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)
export PNR_CLOCK_LATENCY

# the macros that the unit's RAM wrappers picked, read off its netlist
PNR_MACROS := $(sort $(shell grep -ow -e 'fakeram7_[0-9x]*' -e 'fakeregfile_[0-9x]*' $(PNR_NETLIST)))
export ADDITIONAL_LEFS = $(addprefix $(PLATFORM_DIR)/lef/,$(addsuffix .lef,$(PNR_MACROS)))
export ADDITIONAL_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/,$(addsuffix .lib,$(PNR_MACROS)))
export GDS_ALLOW_EMPTY = fake.*
export MACRO_PLACE_HALO = 2 2

# slow and fast corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION ?= 45
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY ?= 0.60
export POST_FINAL_REPORT_TCL = $(dir $(DESIGN_CONFIG))final.tcl

# neighbor reorder
# The ports are timed from one virtual clock at the unit's insertion delay, so
# the tree must reach every register at nearly the same latency. It is kept
# shallow and balanced from a clock pin at the middle of an edge, on a smaller
# die. Pins line all four edges, and a fence keeps the macros off them so
# that the port buffers have rows. The router reaches the macro pins from
# outside, with the wider halo of the last passing run kept around them.
ifeq ($(PNR_UNIT),neighbor_reorder)
export CORE_UTILIZATION = 50
export MACRO_PLACE_HALO = 4 4
export IO_CONSTRAINTS = $(dir $(DESIGN_CONFIG))clock_pin.tcl
export CTS_ARGS = -max_skew 60 -load_ratio 1.2 -sink_clustering_size 64
export PRE_MACRO_PLACE_TCL = $(dir $(DESIGN_CONFIG))macro_fence.tcl
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_access.tcl
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_release.tcl
endif

# neighbor sampler
# Its 22 register-file macros are placed close together. With the common
# settings the router left 1,394 violations after five rounds, 1,378 of them
# on M4 within 1 um of the fakeregfile_128x64 macros and most against their
# supply bars, as in the reorder. It takes the reorder's macro pin access and
# halo.
ifeq ($(PNR_UNIT),sampler)
export MACRO_PLACE_HALO = 4 4
export PRE_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_access.tcl
export POST_DETAIL_ROUTE_TCL = $(dir $(DESIGN_CONFIG))macro_pin_release.tcl
endif

# unpack
# Its 12,359 ports need a die perimeter of about 1,190 um at every second
# track, which 45% utilization does not give.
ifeq ($(PNR_UNIT),unpack)
export CORE_UTILIZATION = 30
endif

# reduction core
# The sampling fields of the job context brought its ports to 14,980, and at
# 45% utilization the die edges give 14,808 pin positions at every second
# track.
ifeq ($(PNR_UNIT),reduce_core)
export CORE_UTILIZATION = 40

# Hold is repaired to 50 ps, because detailed routing takes up to about
# 40 ps of hold slack from input paths of the reduction tree's ports. Repair
# to 0 after global routing left 148 endpoints down to -14.0 ps at WC after
# detailed routing, and repair to 30 ps left 14 down to -7.8 ps.
export HOLD_SLACK_MARGIN = 50
endif

# feature cache core
# The core carries every line between the banks and the reorder buffer, so its
# 16,327 ports fit on its edges only with a pin on every track and a die
# larger than its cells need.
ifeq ($(PNR_UNIT),feature_cache_core)
export CORE_UTILIZATION = 20
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks

# Hold is repaired to 10 ps rather than 0, because detailed routing took 76
# endpoints that global routing had left clean to -1.1 ps at BC, and the flow
# does not repair hold after detailed routing.
export HOLD_SLACK_MARGIN = 10
endif
