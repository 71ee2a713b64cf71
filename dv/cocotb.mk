# cocotb runs: every entry of dv/tests.mk on each of its simulators, in
# build/test/NAME/SIMULATOR, with a Verilator build per parameter set in
# build/verilator/

SIMS := $(SIM_MAIN) verilator
# an entry whose simulators are "ci-verilator" runs on Verilator alone, to save
# processor time in CI. SIM_ALL=1 adds the simulator's run, SIM picks one simulator as
# for any entry, and make test-sim-extra makes the simulator's run of every such entry.
SIM_ALL ?=
SEED ?= 1
TEST_TIMEOUT ?= 3000
VERILATOR_BUILD_JOBS ?= 2
# large generated functions are split so that they compile in parallel
VERILATOR_SPLIT_CFUNCS ?= 2000
# the reduction tree's harnesses take far longer to compile than to run, so
# their models are compiled without optimization
VERILATOR_UNOPTIMIZED ?= abx_reduce_harness abx_norm_harness
# every Verilator build counts line, branch and cover point hits, so make
# coverage reads the data of the test runs themselves
VERILATOR_COVERAGE ?= --coverage-line --coverage-user

COCOTB_CONFIG = $(PYTHON) -m cocotb_tools.config
# each asked once, when first needed
cocotb_gpi_users = $(eval cocotb_gpi_users := $(shell $(COCOTB_CONFIG) --libpython);$(shell $(COCOTB_CONFIG) --pygpi-entry-point))$(cocotb_gpi_users)
cocotb_lib_dir = $(eval cocotb_lib_dir := $(shell $(COCOTB_CONFIG) --lib-dir))$(cocotb_lib_dir)
cocotb_share = $(eval cocotb_share := $(shell $(COCOTB_CONFIG) --share))$(cocotb_share)

TEST_NAMES :=
TEST_RUNS :=
SIM_EXTRA_NAMES :=
VERILATOR_BUILDS :=

comma := ,
empty :=
space := $(empty) $(empty)
define newline


endef

# $(call cocotb_env,name)
cocotb_env = COCOTB_TOPLEVEL=$($(1).top) \
  COCOTB_TEST_MODULES=$(subst $(space),$(comma),$(strip $($(1).modules))) \
  COCOTB_RESULTS_FILE=results.xml COCOTB_RANDOM_SEED=$(SEED) \
  PYGPI_PYTHON_BIN=$(PYTHON) GPI_USERS='$(cocotb_gpi_users)' \
  PYTHONPATH=$(subst $(space),:,$(abspath $($(1).path))) \
  PYTHONPYCACHEPREFIX=$(CURDIR)/build/pycache

# options of every Verilator build
verilator_options = --cc --exe --vpi --assert $(VERILATOR_COVERAGE) --timescale 1ns/1ps \
  --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style --prefix Vtop -o Vtop

# Verilator's runtime library takes most of a unit's compile and is the same in
# every build, so the first build compiles it once, under a lock, into
# build/verilator/runtime, and every build copies it where the compile settings
# it depends on match. A build whose settings differ compiles its own.
VERILATOR_RUNTIME := build/verilator/runtime
VERILATOR_RUNTIME_OBJS := verilated.o verilated_dpi.o verilated_vpi.o verilated_cov.o \
  verilated_covergroup.o verilated_threads.o
verilator_settings = grep -E '^VM_(C11|COVERAGE|SC|TIMING|TRACE[A-Z_]*|VPI) =' $(1)/Vtop_classes.mk 2>/dev/null
verilator_runtime = flock $(VERILATOR_RUNTIME).lock sh -c "mkdir -p $(VERILATOR_RUNTIME) && \
  printf 'module abx_verilator_runtime;\nendmodule\n' > $(VERILATOR_RUNTIME)/runtime.sv && \
  verilator $(verilator_options) --top-module abx_verilator_runtime $(abspath $(VERILATOR_RUNTIME))/runtime.sv \
  -Mdir $(VERILATOR_RUNTIME) && MAKEFLAGS= make -C $(VERILATOR_RUNTIME) -f Vtop.mk -j $(VERILATOR_BUILD_JOBS) \
  $(VERILATOR_RUNTIME_OBJS)" > $(1)/runtime.log 2>&1 && \
  [ "$$($(call verilator_settings,$(VERILATOR_RUNTIME)))" = "$$($(call verilator_settings,$(1)))" ] && \
  cp $(addprefix $(VERILATOR_RUNTIME)/,$(VERILATOR_RUNTIME_OBJS)) $(1)/ || true

# VERILATOR_PRUNE=1 deletes a build's precompiled headers and objects once
# Vtop is linked. the headers take about 170 MB a build, so the 36 builds of
# a CI run would otherwise fill some 4 GB of disk. a later build then
# compiles from scratch.
VERILATOR_PRUNE ?=

# cocotb reaches only the toplevel's own signals and parameters and the few
# internal ones in dv/cocotb_public.vlt, so only those are public. making the
# whole design public kept every net and made the top's C++ take most of an
# hour to compile.
# $(call verilator_build,directory,top,parameters,file lists)
verilator_build = { printf '`verilator_config\npublic_flat_rw -module "%s" -var "*"\n' $(2) > $(1)/public.vlt && \
  verilator $(verilator_options) $(1)/public.vlt $(abspath dv/cocotb_public.vlt) \
  --output-split 20000 --output-split-cfuncs $(VERILATOR_SPLIT_CFUNCS) \
  --top-module $(2) $(3) $(addprefix -F ,$(abspath $(4))) -Mdir $(1) \
  -LDFLAGS '-Wl,-rpath,$(cocotb_lib_dir) -L$(cocotb_lib_dir) -lcocotbvpi_verilator' \
  $(cocotb_share)/lib/verilator/verilator.cpp && \
  { $(call verilator_runtime,$(1)); } && \
  MAKEFLAGS= make -C $(1) -f Vtop.mk -j $(VERILATOR_BUILD_JOBS) \
  $(if $(filter $(2),$(VERILATOR_UNOPTIMIZED)),OPT_FAST=-O0) Vtop \
  $(if $(filter 1,$(VERILATOR_PRUNE)),&& rm -f $(1)/*.gch $(1)/*.o $(1)/*.a); }

# $(call cocotb_run,name,simulator): the command, run inside the run folder.
# Verilator stops at the first failed assertion, so a run that must fire
# several goes on past them, and any other assertion is still logged.
cocotb_run_verilator = $(abspath $($(1).build))/Vtop +verilator+rand+reset+2 +verilator+seed+$(SEED) \
  $(if $($(1).expect),+verilator+error+limit+100)
cocotb_run_$(SIM_MAIN) = $(call sim_cocotb,$($(1).top),$($(1).params),$($(1).lists),$(SEED))

cocotb_sims = $(if $(filter ci-verilator,$(1)),$(if $(filter 1,$(SIM_ALL))$(SIM),$(SIMS),verilator),$(or $(1),$(SIMS)))

define cocotb_one
TEST_NAMES += $(1)
$(1).top := $(2)
$(1).lists := $(3) $(SIM_MACROS)
$(1).modules := $(4)
$(1).path := $(5)
$(1).params := $(6)
$(1).expect := $(8)
$(1).sims := $(filter $(or $(SIM),$(SIMS)),$(call cocotb_sims,$(7)))
$(if $(filter ci-verilator,$(7)),SIM_EXTRA_NAMES += $(1))
$(1).build := build/verilator/$(2)-$(shell printf '%s' '$(6) $(3)' | md5sum | cut -c1-8)
$(1).runs := $$(foreach sim,$$($(1).sims),build/test/$(1)/$$(sim))
TEST_RUNS += $$($(1).runs)

$$(foreach sim,$$($(1).sims),$$(eval $$(call cocotb_run_rule,$(1),$$(sim))))
$$(if $$(filter $$($(1).build),$$(VERILATOR_BUILDS)),,$$(eval $$(call verilator_build_rule,$(1))))

.PHONY: test-$(1)
test-$(1): $$($(1).runs)
	@$$(PYTHON) dv/check_results.py $$^
endef

# $(call cocotb_test,NAME,TOPLEVEL,FILE LISTS,TEST MODULES,PYTHON PATH,PARAMETERS[,SIMULATORS[,ASSERTION[,FILTER[,GROUPS]]]])
# FILTER is a regular expression that picks the run's tests by name. GROUPS splits
# a long run into runs that go side by side on one build: NAME_part1 and on take
# one group each (test names joined by |, groups separated by spaces), and a last
# part takes every other test, so a test added later still runs. make test-NAME
# runs every part.
cocotb_test = $(if $(10),$(call cocotb_parts,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8),$(9),$(10)),$(call \
  cocotb_one,$(1),$(2),$(3),$(4),$(5),$(6),$(7),$(8))$(if $(9),$(call cocotb_filter,$(1),$(9))))

# a filter holds no $ or comma, and \b ends a test name in place of $
cocotb_filter = $(newline)$$(foreach sim,$$($(1).sims),$$(eval build/test/$(1)/$$(sim): export COCOTB_TEST_FILTER := $(2)))$(newline)

# $(call cocotb_parts,NAME,...,FILTER,GROUPS): part K takes group K, and the part after
# the last group every test in none
cocotb_numbers := 1 2 3 4 5 6 7 8 9
cocotb_count = $(wordlist 1,$(words $(1)),$(cocotb_numbers))
cocotb_parts = $(if $(word 9,$(10)),$(error $(1) has more than 8 groups))$(foreach part,$(call cocotb_count,$(10)),$(call \
  cocotb_one,$(1)_part$(part),$(2),$(3),$(4),$(5),$(6),$(7),$(8))$(call \
  cocotb_filter,$(1)_part$(part),$(if $(9),^(?=.*($(9))).*)\.($(word $(part),$(10)))\b))$(call \
  cocotb_one,$(1)_part$(words x $(10)),$(2),$(3),$(4),$(5),$(6),$(7),$(8))$(call \
  cocotb_filter,$(1)_part$(words x $(10)),^(?!.*\.($(subst $(space),|,$(strip $(10))))\b)$(if $(9),.*($(9))))$(call \
  cocotb_aggregate,$(1),$(addprefix $(1)_part,$(call cocotb_count,x $(10))))

define cocotb_aggregate

$(1).runs = $$(foreach part,$(2),$$($$(part).runs))
.PHONY: test-$(1)
test-$(1): $$($(1).runs)
	@$$(PYTHON) dv/check_results.py $$^
endef

define cocotb_run_rule
.PHONY: build/test/$(1)/$(2)
build/test/$(1)/$(2): $(if $(filter verilator,$(2)),$($(1).build)/.built)
	@rm -rf $$@ && mkdir -p $$@
	@$(if $($(1).expect),echo $($(1).expect) > $$@/expected_error,true)
	@cd $$@ && start=$$$$(date +%s) && if [ $(2) != verilator ] || [ -x $(abspath $($(1).build))/Vtop ]; then \
	  env $$(call cocotb_env,$(1)) timeout $(TEST_TIMEOUT) $$(call cocotb_run_$(2),$(1)) > log 2>&1; \
	  echo $$$$? > exit_code; else echo build > exit_code; fi; \
	  times > cpu; echo $$$$(( $$$$(date +%s) - start )) > seconds
	@$$(PYTHON) dv/check_results.py --run $$@
endef

# A failed build is reported by the runs that use it, so the other runs go on.
define verilator_build_rule
VERILATOR_BUILDS += $($(1).build)
.PHONY: $($(1).build)/.built
$($(1).build)/.built:
	@mkdir -p $($(1).build)
	@echo "verilator build of $($(1).top) $($(1).params) in $($(1).build)"
	@start=$$$$(date +%s); \
	  $$(call verilator_build,$($(1).build),$($(1).top),$($(1).params),$($(1).lists)) \
	  > $($(1).build)/build.log 2>&1 || { echo "verilator build failed: $($(1).build)/build.log"; rm -f $($(1).build)/Vtop; }; \
	  times > $($(1).build)/cpu; echo $$$$(( $$$$(date +%s) - start )) > $($(1).build)/seconds
endef

.PHONY: test-sim-extra
test-sim-extra:
	@$(MAKE) --no-print-directory SIM=$(SIM_MAIN) $(addprefix test-,$(SIM_EXTRA_NAMES))
