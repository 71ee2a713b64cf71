# simulator
SIM_MAIN := poppy
SIM_TOOL_VERSION := poppy --version

# cocotb loads through the simulator's VPI under the name icarus
SIM_VPI_NAME := icarus

# $(call sim_cocotb,top,parameters,file lists,seed)
# the library path is asked by the run's own shell, so an empty answer fails that run
sim_cocotb = poppy sim $(addprefix -F ,$(abspath $(3))) --top $(1) $(2) \
  --timescale 1ns/1ps --seed $(4) --threads 1 \
  -vpi "$$($(COCOTB_CONFIG) --lib-name-path vpi $(SIM_VPI_NAME))"

# $(call sim_random_start,module): every instance of the module starts from
# random two-state flop and memory contents, drawn from the run's seed
sim_random_start = --two-state=random:$(SEED) --two-state-module $(1)

# synthesis
SYN_TOOL_VERSION := gatesyn --version
SYN_STUBS := rtl/macros/blackbox_stubs.sv

# $(call syn_lint,top,parameters,file lists)
syn_lint = gatesyn lint --top $(1) $(2) --rules chip --no-latches \
  --ours $(abspath $(SYN_STUBS)) --empty-blackboxes \
  $(addprefix -F ,$(abspath $(3)))

# router and equivalence checker
PNR_TOOL_VERSION := laypnr --version
EQUIV_TOOL_VERSION := eqcheck --version
PNR := laypnr
# $(call equiv,job file)
equiv = eqcheck --config $(1)

# $(call syn_run,output folder,parameters) with the settings of syn/syn.mk in
# the environment; the log goes to the output folder
SYN_SCRIPT := tools/synth.tcl
syn_run = SYN_STUBS=$(abspath $(SYN_STUBS)) SYN_PARAMETERS='$(patsubst -G%,%,$(2))' \
  gatesyn $(SYN_SCRIPT) $(1) > $(1)/log.txt 2>&1 \
  || { tail -n 20 $(1)/log.txt; exit 1; }

# $(call pnr_flow,config,work folder,variables,targets): the stock flow with
# the router in OpenROAD's place
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) \
  OPENROAD_EXE=$$(command -v $(PNR)) NUM_CORES=$(PNR_CORES) $(3) $(4)

# $(call pnr_equiv,folder,top,parameters,netlist,stages): proves a routed
# netlist equal to the RTL; the checker runs in the folder with its inputs in
# folder/in and the outcome goes to folder/exit_code
PNR_EQUIV_BUDGET_S ?= 1800
pnr_equiv = SYN_STUBS=$(abspath $(SYN_STUBS)) SYN_FILE_LISTS='$(abspath $(SYN_FILE_LISTS))' \
  SYN_CELL_LIBS='$(SYN_CELL_LIBS)' SYN_MACRO_LIBS='$(SYN_MACRO_LIBS)' \
  EQUIV_BUDGET_S=$(PNR_EQUIV_BUDGET_S) EQUIV_THREADS=$(PNR_CORES) \
  bash tools/pnr_equiv.sh $(1) $(2) '$(patsubst -G%,%,$(3))' $(4) $(5)

# netlist runs take the platform's cell models without their timing
SIM_NETLIST_OPTIONS := -nospecify --build-threads 2
