PLATFORM_DIR ?= $(FLOW_HOME)/platforms/asap7
SYN_LIB_DIR := $(PLATFORM_DIR)/lib/NLDM
SYN_LEF_DIR := $(PLATFORM_DIR)/lef

# slow corner, standard cells first because the first library sets the time unit
SYN_CELL_LIBS := $(addprefix $(SYN_LIB_DIR)/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz \
  INVBUF_RVT_SS_nldm_220122.lib.gz \
  OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib \
  SIMPLE_RVT_SS_nldm_211120.lib.gz)

# every shape that the RAM wrappers can pick
SYN_MACROS := \
  fakeram7_64x21 fakeram7_64x25 fakeram7_64x28 fakeram7_64x256 fakeram7_128x64 \
  fakeram7_256x32 fakeram7_256x34 fakeram7_256x256 fakeram7_2048x39 \
  fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
SYN_MACRO_LIBS := $(addprefix $(SYN_LIB_DIR)/,$(addsuffix .lib,$(SYN_MACROS)))

SYN_TECH_LEF := $(SYN_LEF_DIR)/asap7_tech_1x_201209.lef
SYN_CELL_LEF := $(SYN_LEF_DIR)/asap7sc7p5t_28_R_1x_220121a.lef
SYN_MACRO_LEFS := $(addprefix $(SYN_LEF_DIR)/,$(addsuffix .lef,$(SYN_MACROS)))

# the platform's own list, kept so that layout sees the same cells
SYN_DONT_USE := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# modules kept whole, so that area and flops are reported per unit
SYN_UNITS := abx_cmd abx_csr_walker abx_index_streamer abx_gather_issue \
  abx_axi_rd_mgr abx_neighbor_reorder abx_unpack abx_reduce abx_norm_pack \
  abx_writeback abx_sampler

# only builds with a cache have the cache unit
synth-default: SYN_UNITS += abx_feature_cache

SYN_TOP := $(TOP)
SYN_FILE_LISTS := $(DESIGN_LISTS)
SYN_SDC := syn/abx_top.sdc
SYN_THREADS ?= 4
SYN_EFFORT ?= medium

export SYN_CELL_LIBS SYN_MACRO_LIBS SYN_TECH_LEF SYN_CELL_LEF SYN_MACRO_LEFS \
  SYN_DONT_USE SYN_UNITS SYN_TOP SYN_FILE_LISTS SYN_SDC SYN_THREADS SYN_EFFORT
