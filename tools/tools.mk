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

# netlist runs take the platform's cell models without their timing
SIM_NETLIST_OPTIONS := -nospecify --build-threads 2
