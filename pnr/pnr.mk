PNR_UNITS := neighbor_reorder feature_cache_bank reduce_tree norm_pack
PNR_DIR := build/pnr
PNR_CORES ?= 4
PNR_CONFIG := pnr/config.mk
PNR_SDC := pnr/unit.sdc
PNR_SYN_SDC := syn/abx_unit.sdc

# parameter overrides (-GNAME=VALUE) of a unit laid out below its full size
PNR_PARAMETERS_neighbor_reorder ?=
PNR_PARAMETERS_feature_cache_bank ?=
PNR_PARAMETERS_reduce_tree ?=
PNR_PARAMETERS_norm_pack ?=

# clock insertion delay of each unit at the slow corner, in ps, from its last
# layout run (6_clock_latency.rpt); the ports' virtual clock takes it
PNR_CLOCK_LATENCY ?= 400
PNR_CLOCK_LATENCY_neighbor_reorder ?= 380
PNR_CLOCK_LATENCY_reduce_tree ?= 420
PNR_CLOCK_LATENCY_feature_cache_bank ?= 290
PNR_CLOCK_LATENCY_writeback ?= 150

pnr_netlist = $(PNR_DIR)/$(1)/syn/abx_$(1).v

.PHONY: pnr pnr-equiv
# every unit runs, whatever became of the one before, and the table at the end
# judges them all
pnr:
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-$$unit || status=1; done; \
	python3 pnr/report.py $(addprefix $(PNR_DIR)/,$(PNR_UNITS)) || status=1; exit $$status

# each unit: synthesis of the unit alone, the flow from floorplan to the final
# reports, then the equivalence check of the routed netlist
pnr-%:
	$(MAKE) --no-print-directory pnr-syn-$*
	-$(MAKE) --no-print-directory pnr-flow-$*
	-$(MAKE) --no-print-directory pnr-equiv-$*
	python3 pnr/report.py $(PNR_DIR)/$*

pnr-syn-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/syn
	SYN_TOP=abx_$* SYN_UNITS= SYN_SDC=$(PNR_SYN_SDC) SYN_STAGES=$(abspath $(PNR_DIR)/$*/syn/stages) \
	  $(call syn_run,$(PNR_DIR)/$*/syn,$(PNR_PARAMETERS_$*))

pnr-flow-%:
	@rm -rf $(addprefix $(PNR_DIR)/$*/,logs objects reports results flow.log start end)
	@date +%s > $(PNR_DIR)/$*/start
	$(call pnr_flow,$(PNR_CONFIG),$(PNR_DIR)/$*,PNR_UNIT=$* PNR_TOP=abx_$* \
	  PNR_NETLIST=$(abspath $(call pnr_netlist,$*)) PNR_SDC=$(abspath $(PNR_SDC)) \
	  PNR_CLOCK_LATENCY=$(or $(PNR_CLOCK_LATENCY_$*),$(PNR_CLOCK_LATENCY)),finish) \
	  > $(PNR_DIR)/$*/flow.log 2>&1 || { tail -n 30 $(PNR_DIR)/$*/flow.log; exit 1; }
	@date +%s > $(PNR_DIR)/$*/end

pnr-equiv: $(addprefix pnr-equiv-,$(PNR_UNITS))
pnr-equiv-%:
	$(call pnr_equiv,$(PNR_DIR)/$*/equiv,abx_$*,$(PNR_PARAMETERS_$*),$(PNR_DIR)/$*/results/asap7/$*/base/6_final.v,$(PNR_DIR)/$*/syn/stages)
