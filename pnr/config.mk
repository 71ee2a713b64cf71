export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE = $(PNR_SDC)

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
