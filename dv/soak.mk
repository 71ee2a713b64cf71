# random-mix soak, outside CI
SOAK_SEEDS ?= 1001-1012
SOAK_BUILDS ?= default nocache
SOAK_SIM ?= verilator
SOAK_JOBS ?= 3
SOAK_BATCHES ?= 6
SOAK_BATCH_JOBS ?= 8
# share of batches that also draw failing jobs and an abort
SOAK_FAULTS ?= 0.5
SOAK_TIMEOUT ?= 5400
# the simulator's seed, which draws Verilator's random start, follows the run's seed
# unless SOAK_START_SEED fixes it
SOAK_START_SEED ?=

# a range first-last stands for every seed in it
soak_seeds := $(foreach item,$(SOAK_SEEDS),$(if $(findstring -,$(item)),$(shell seq $(subst -, ,$(item))),$(item)))
SOAK_DIR ?= build/soak
SOAK_SUMMARY ?= $(SOAK_DIR)/summary.txt

# each build gets the run settings of a test entry, so that it shares the
# Verilator build and run command of the CI runs with the same parameters
define soak_build
soak_$(1).top := abx_tb_top
soak_$(1).lists := rtl/abx_top.f dv/tb/abx_tb.f $(SIM_MACROS)
soak_$(1).modules := test_abx_random_mix
soak_$(1).path := dv/tests dv/tb dv/model
soak_$(1).params := $(BUILD_$(1))
soak_$(1).expect :=
soak_$(1).build := build/verilator/abx_tb_top-$(shell printf '%s' '$(BUILD_$(1)) rtl/abx_top.f dv/tb/abx_tb.f' | md5sum | cut -c1-8)
$$(if $$(filter $$(soak_$(1).build),$$(VERILATOR_BUILDS)),,$$(eval $$(call verilator_build_rule,soak_$(1))))
endef

define soak_run
SOAK_RUNS += $(SOAK_DIR)/$(1)/$(2)/$(3)
.PHONY: $(SOAK_DIR)/$(1)/$(2)/$(3)
$(SOAK_DIR)/$(1)/$(2)/$(3): SEED := $(or $(SOAK_START_SEED),$(3))
$(SOAK_DIR)/$(1)/$(2)/$(3): export ABX_SEED := $(3)
$(SOAK_DIR)/$(1)/$(2)/$(3): export ABX_RANDOM_JOBS := $(SOAK_BATCH_JOBS)
$(SOAK_DIR)/$(1)/$(2)/$(3): export ABX_RANDOM_BATCHES := $(SOAK_BATCHES)
$(SOAK_DIR)/$(1)/$(2)/$(3): export ABX_RANDOM_FAULTS := $(SOAK_FAULTS)
$(SOAK_DIR)/$(1)/$(2)/$(3):
	@rm -rf $$@ && mkdir -p $$@ && echo $$(SEED) > $$@/simulator_seed
	@cd $$@ && start=$$$$(date +%s) && if [ $(2) != verilator ] || [ -x $(abspath $(soak_$(1).build))/Vtop ]; then \
	  env $$(call cocotb_env,soak_$(1)) timeout $(SOAK_TIMEOUT) $$(call cocotb_run_$(2),soak_$(1)) > log 2>&1; \
	  echo $$$$? > exit_code; else echo build > exit_code; fi; \
	  echo $$$$(( $$$$(date +%s) - start )) > seconds
	@$$(PYTHON) dv/soak_summary.py --run $$@
endef

# the parameter ends of the top, which the soak takes besides the shipped builds
SOAK_ENDS := slots16 slots128 out32 out256 one_port cache32
BUILD_slots16 ?= -GDEST_SLOTS=16
BUILD_slots128 ?= -GDEST_SLOTS=128
BUILD_out32 ?= -GFEAT_OUTSTANDING=32
BUILD_out256 ?= -GFEAT_OUTSTANDING=256
BUILD_one_port ?= -GFEAT_PORTS=1
BUILD_cache32 ?= -GCACHE_KB=32
soak_check = $(if $(filter $(1),$(BUILDS) $(SOAK_ENDS)),,$(error unknown soak build $(1), \
  the builds are $(BUILDS) $(SOAK_ENDS)))

SOAK_RUNS :=
$(foreach build,$(SOAK_BUILDS),$(call soak_check,$(build))$(eval $(call soak_build,$(build))))
$(foreach build,$(SOAK_BUILDS),$(foreach sim,$(SOAK_SIM),$(foreach seed,$(soak_seeds),$(eval $(call soak_run,$(build),$(sim),$(seed))))))

# one Verilator build at a time, then the runs side by side. SOAK_BUILD=no
# takes the builds as they are, because a build is remade in full each time.
SOAK_BUILD ?= yes
.PHONY: soak soak-builds soak-runs
soak:
	@$(if $(filter yes,$(SOAK_BUILD)),$(MAKE) --no-print-directory soak-builds,true)
	@$(MAKE) --no-print-directory -j$(SOAK_JOBS) soak-runs || true
	@$(PYTHON) dv/soak_summary.py --summary $(SOAK_SUMMARY) --jobs $(SOAK_JOBS) $(SOAK_RUNS)

soak-builds: $(if $(filter verilator,$(SOAK_SIM)),$(foreach build,$(SOAK_BUILDS),$(soak_$(build).build)/.built))

soak-runs: $(SOAK_RUNS)

# the summary of runs already made, for example of a soak that was stopped
.PHONY: soak-summary
soak-summary:
	@$(PYTHON) dv/soak_summary.py --summary $(SOAK_SUMMARY) --jobs $(SOAK_JOBS) $(SOAK_RUNS)
