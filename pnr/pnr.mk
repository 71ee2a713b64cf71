PNR_UNITS := cmd csr_walker index_streamer sampler gather_issue rd_mgr_desc rd_mgr_feat \
  feature_cache_bank feature_cache_core neighbor_reorder unpack reduce_tree reduce_core \
  norm_pack writeback
PNR_DIR := build/pnr
PNR_CORES ?= 4
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/unit.sdc
PNR_SYN_SDC := syn/abx_unit.sdc

# top module of each unit, abx_<unit> unless named here
PNR_TOP_rd_mgr_desc := abx_axi_rd_mgr
PNR_TOP_rd_mgr_feat := abx_axi_rd_mgr
pnr_top = $(or $(PNR_TOP_$(1)),abx_$(1))

# parameter overrides (-GNAME=VALUE) of each unit. the read managers take the
# values that abx_top passes them in the default build, from abx_pkg
PNR_PARAMETERS_rd_mgr_desc ?= -GDataW=256 -GIdW=6 -GNumIds=64 -GNumClients=5 -GDestW=8 \
  -GBeatsPerReq=2
PNR_PARAMETERS_rd_mgr_feat ?= -GDataW=512 -GIdW=8 -GNumIds=192 -GNumClients=2 -GDestW=11 \
  -GBeatsPerReq=1

# clock insertion delay assumed for each unit at the slow corner, in ps, which
# the clock carries until its tree is built. the figures were set from earlier
# layout runs and several no longer match the tree (6_clock_latency.rpt); they
# only shape placement, since every port is timed from a flop once the tree
# exists
PNR_CLOCK_LATENCY ?= 400
PNR_CLOCK_LATENCY_neighbor_reorder ?= 380
PNR_CLOCK_LATENCY_reduce_tree ?= 420
PNR_CLOCK_LATENCY_feature_cache_bank ?= 170
PNR_CLOCK_LATENCY_feature_cache_core ?= 450
PNR_CLOCK_LATENCY_csr_walker ?= 360
PNR_CLOCK_LATENCY_gather_issue ?= 340
PNR_CLOCK_LATENCY_index_streamer ?= 300
PNR_CLOCK_LATENCY_writeback ?= 150

# the sampler keeps the default figure, which lies inside its tree's spread
# of 136 to 443 ps at WC from the macro clock pins to the latest flop
PNR_CLOCK_LATENCY_sampler ?= 400

# copies of each unit in the default top, one unless given
PNR_COPIES_feature_cache_bank := 8
PNR_COPIES_rd_mgr_feat := 2
pnr_copies = $(or $(PNR_COPIES_$(1)),1)

# largest difference, in percent, between the units' cells over every copy and
# the cells of the top's own synthesis, which optimizes across unit borders
# and adds the top's glue logic
PNR_CELLS_TOLERANCE ?= 10
PNR_CELLS_TOP ?= build/syn/default

pnr_netlist = $(PNR_DIR)/$(1)/syn/$(call pnr_top,$(1)).v

.PHONY: pnr pnr-equiv pnr-report pnr-cells
# every unit runs, whatever became of the one before, and the table at the end
# judges them all
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	python3 pnr/report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; exit $$status

pnr-report:
	python3 pnr/report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS))

# the units' synthesized cells against the top's, from earlier pnr-syn-UNIT
# runs and make synth-default
pnr-cells:
	python3 pnr/cells.py --top $(PNR_CELLS_TOP) --tolerance $(PNR_CELLS_TOLERANCE) \
	  $(foreach unit,$(PNR_UNITS),$(unit):$(PNR_DIR)/$(unit)/syn:$(call pnr_top,$(unit)):$(call pnr_copies,$(unit)))

# each unit: synthesis of the unit alone, the flow from floorplan to the final
# reports, then the equivalence check of the routed netlist
pnr-%:
	$(MAKE) --no-print-directory pnr-syn-$*
	-$(MAKE) --no-print-directory pnr-flow-$*
	-$(MAKE) --no-print-directory pnr-equiv-$*
	python3 pnr/report.py $(PNR_DIR)/$*

pnr-syn-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/syn
	SYN_TOP=$(call pnr_top,$*) SYN_UNITS= SYN_SDC=$(PNR_SYN_SDC) SYN_STAGES=$(abspath $(PNR_DIR)/$*/syn/stages) \
	  $(call syn_run,$(PNR_DIR)/$*/syn,$(PNR_PARAMETERS_$*))

pnr-flow-%:
	@rm -rf $(addprefix $(PNR_DIR)/$*/,logs objects reports results flow.log start end)
	@date +%s > $(PNR_DIR)/$*/start
	$(call pnr_flow,$(PNR_CONFIG),$(PNR_DIR)/$*,PNR_UNIT=$* PNR_TOP=$(call pnr_top,$*) \
	  PNR_NETLIST=$(abspath $(call pnr_netlist,$*)) PNR_SDC=$(abspath $(PNR_SDC)) \
	  PNR_CLOCK_LATENCY=$(or $(PNR_CLOCK_LATENCY_$*),$(PNR_CLOCK_LATENCY)),finish) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@date +%s > $(PNR_DIR)/$*/end

pnr-equiv: $(addprefix pnr-equiv-,$(PNR_UNITS))
pnr-equiv-%:
	$(call pnr_equiv,$(PNR_DIR)/$*/equiv,$(call pnr_top,$*),$(PNR_PARAMETERS_$*),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/syn/stages)
