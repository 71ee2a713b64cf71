# the design from unknown flop values. Verilator has no unknown value and starts every
# flop at a random one, so its run checks only that the outputs are idle out of reset
$(eval $(call cocotb_test,top_reset_x,abx_tb_top,rtl/abx_top.f dv/tb/abx_tb.f,test_abx_reset_x,dv/tests dv/tb dv/model,))

# make netlist: the synthesized top of one build in the simulator, from unknown
# flop values, with the platform's cell models. It runs outside CI and
# synthesizes the build first where its netlist is missing.
NETLIST_BUILD ?= default
NETLIST := build/syn/$(NETLIST_BUILD)/abx_top.v
NETLIST_DIR := build/netlist/$(NETLIST_BUILD)
NETLIST_CELL_DIR := $(PLATFORM_DIR)/verilog/stdcell
NETLIST_CELLS := $(sort $(wildcard $(NETLIST_CELL_DIR)/*RVT*.v)) $(NETLIST_CELL_DIR)/empty.v
NETLIST_TIMEOUT ?= 14400

# one run, so that the netlist is built once: the reset check first, while
# every flop is still unknown, then the main path on FP32 sum and a short
# sampled job
netlist.modules := test_abx_reset_x test_abx_main test_abx_sampling
netlist.top := abx_tb_top
netlist.path := dv/tests dv/tb dv/model
# the tests that fit the run time of a netlist
NETLIST_FILTER ?= test_reset_from_unknown|test_registers_after_reset|test_node_first_offset|test_sampled_short_job

NETLIST_RUN := $(NETLIST_DIR)/run

.PHONY: netlist $(NETLIST_RUN)
netlist: $(NETLIST_RUN)
	@$(PYTHON) dv/check_results.py $^

# synthesized again only when the design or its constraints are newer
build/syn/%/abx_top.v: $(wildcard rtl/*.sv rtl/*.f rtl/*/*.sv rtl/*/*.f syn/abx_top.sdc)
	$(MAKE) --no-print-directory synth-$* VENV=$(VENV)

# the netlist and cell models as one file list, since their paths are known only here
$(NETLIST_DIR)/design.f: $(NETLIST)
	@mkdir -p $(@D)
	@for file in $(NETLIST_CELLS); do \
	  [ -f $$file ] || { echo "cell model $$file missing"; exit 1; }; done
	@printf '%s\n' $(abspath $(NETLIST)) $(NETLIST_CELLS) > $@

# the testbench without its cover modules, which bind into the top's internals
NETLIST_LISTS := dv/tb/abx_tb_netlist.f $(SIM_MACROS) $(NETLIST_DIR)/design.f
NETLIST_PARAMS := -DABX_NETLIST $(SIM_NETLIST_OPTIONS) $(BUILD_$(NETLIST_BUILD))

$(NETLIST_RUN): $(NETLIST_DIR)/design.f
	@rm -rf $@ && mkdir -p $@
	@echo "netlist run of build $(NETLIST_BUILD) in $@"
	@cd $@ && start=$$(date +%s) && \
	  env $(call cocotb_env,netlist) COCOTB_TEST_FILTER='$(NETLIST_FILTER)' \
	  timeout $(NETLIST_TIMEOUT) $(call sim_cocotb,abx_tb_top,$(NETLIST_PARAMS),$(NETLIST_LISTS),$(SEED)) \
	  > log 2>&1; echo $$? > exit_code; echo $$(( $$(date +%s) - start )) > seconds
	@$(PYTHON) dv/check_results.py --run $@
