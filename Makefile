include tools/tools.mk

VENV ?= build/venv
PYTHON := $(abspath $(VENV))/bin/python

TOP := abx_top
DESIGN_LISTS := rtl/abx_top.f
SIM_MACROS := rtl/abx_macros_sim.f

# shipped builds, each a set of parameter overrides of the top
-include rtl/builds.mk
BUILDS ?= default nocache
BUILD_default ?=
BUILD_nocache ?= -GCACHE_KB=0

include syn/syn.mk
include pnr/pnr.mk
include dv/cocotb.mk
include dv/tests.mk
include $(sort $(wildcard dv/tests_*.mk))
include dv/formal/formal.mk

# the longest runs, longest first, so that none is left to run alone at the end: first
# those of over about four minutes on the simulator, then those that CI makes on Verilator
# alone, which the top's own make starts once its build is done. The two unit runs of the
# reduction tree follow the first few, because their Verilator builds take about as long
# as the top's.
LONG_RUNS := top_control_slots16_part1 top_perf top_perf_nocache unit_reduce_norm unit_norm \
  top_usecase_4 top_ops_part2 top_review_long_row_hub_slots16 top_control_part1 \
  top_main_one_port_part3 top_counters_at_completion_nocache top_ops_part1 \
  top_usecase_3 top_usecase_3_cached top_usecase_1_cached top_short_row_rates_part1 \
  top_usecase_1_bypass top_usecase_6 top_sampling_s1 top_short_row_rates_part2 top_sampling_s2 \
  top_usecase_2 top_usecase_2_degree_5 top_usecase_2_degree_8 top_short_row_rate_part2 \
  top_short_row_rate_part1 top_review_rmat_cold top_review_next_stream
$(foreach name,$(LONG_RUNS),$(if $(filter $(name),$(TEST_NAMES)),,$(error LONG_RUNS names $(name), which is no run)))

# $(call unique,words): each word once, where it first stands
unique = $(if $(1),$(firstword $(1)) $(call unique,$(filter-out $(firstword $(1)),$(1))))

# top-level runs next, since they and the top's Verilator build take longest
TEST_ORDER := $(call unique,$(foreach name,$(LONG_RUNS),$(filter build/test/$(name)/%,$(TEST_RUNS))) \
  $(filter build/test/top_%,$(TEST_RUNS)) $(TEST_RUNS))
TOP_VERILATOR_RUNS := $(filter build/test/top_%/verilator,$(TEST_ORDER))
VERILATOR_RUNS := $(filter %/verilator,$(TEST_RUNS))

.PHONY: all ci lint test elab coverage coverage-target model synth clean
all: ci

# every step runs and records its outcome in build/ci/STEP, so one failure
# does not hide another. the top's Verilator build and runs go to a make of
# their own beside the one for everything else, sharing its job slots, because
# a single make starts a run whose build is still going only once it has
# started every other job.
# the longest steps start first, formal with every proof at once
CI_STEPS := formal mutants lint elab test coverage coverage-target
CI_LATE := test coverage coverage-target
CI_EARLY := $(filter-out $(CI_LATE),$(CI_STEPS))
CI_DIR := build/ci
# the top's Verilator build holds up every top-level Verilator run, so it compiles
# wider than the others
CI_TOP_BUILD_JOBS ?= 4
CI_START := $(shell date +%s)

# $(call ci_step,name,command): runs the command and records its outcome
ci_step = @rm -rf $(CI_DIR)/$(1) && mkdir -p $(CI_DIR)/$(1) && start=$$(date +%s); \
  ( $(2) ) > $(CI_DIR)/$(1)/log 2>&1; echo $$? > $(CI_DIR)/$(1)/exit_code; times > $(CI_DIR)/$(1)/cpu; \
  echo $$(( $$(date +%s) - start )) > $(CI_DIR)/$(1)/seconds; date +%s > $(CI_DIR)/$(1)/finished; \
  $(PYTHON) dv/check_results.py --step $(CI_DIR)/$(1)

.PHONY: ci-top ci-rest ci-late $(addprefix ci-,$(CI_STEPS))
ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR); status=0; \
	  $(MAKE) --no-print-directory ci-top VERILATOR_BUILD_JOBS=$(CI_TOP_BUILD_JOBS) & top=$$!; \
	  $(MAKE) --no-print-directory ci-rest || status=1; wait $$top || status=1; \
	  $(MAKE) --no-print-directory ci-late || status=1; times > $(CI_DIR)/cpu; \
	  $(PYTHON) dv/check_results.py --ci --start $(CI_START) $(addprefix $(CI_DIR)/,$(CI_STEPS)) \
	    --runs $(TEST_RUNS) || status=1; \
	  exit $$status

ci-top: $(TOP_VERILATOR_RUNS)
ci-late: $(addprefix ci-,$(CI_LATE))

# the mutation step makes the unmutated runs of its tests, so they leave this list
MUTANT_BASELINES = $(addsuffix /$(MUTANT_SIM),$(addprefix build/test/,$(or \
  $(shell $(PYTHON) dv/mutants/run.py --list-tests),$(error no tests listed by dv/mutants/run.py))))
ci-rest:
	@$(MAKE) --no-print-directory $(addprefix ci-,$(CI_EARLY)) \
	  $(filter-out $(TOP_VERILATOR_RUNS) $(MUTANT_BASELINES),$(TEST_ORDER))

$(addprefix ci-,$(filter-out formal mutants,$(CI_EARLY))): ci-%:
	$(call ci_step,$*,$(MAKE) --no-print-directory $*)

ci-formal:
	$(call ci_step,formal,$(MAKE) --no-print-directory formal FORMAL_JOBS=$(words $(FORMAL_RUNS)))

# the step makes the unmutated runs of its tests in this tree, where the test
# step takes them as its own, so no test runs twice. waiting for the test
# step's runs instead held it back until make had started every test run,
# about 30 minutes into the run, because make reached its recipe again only then.
# a sound proof of an equivalent row takes minutes to half an hour, so CI takes
# it from the table's status and make mutants proves every such row again.
MUTANT_SIM := $(or $(SIM),$(SIM_MAIN))
ci-mutants:
	$(call ci_step,mutants,$(MUTANTS_RUN) --in-tree --timeout $(TEST_TIMEOUT) --recorded-proofs)

ci-test:
	$(call ci_step,test,$(PYTHON) dv/check_results.py $(TEST_RUNS))

ci-coverage:
	$(call ci_step,coverage,$(PYTHON) dv/coverage/report.py $(VERILATOR_RUNS))

ci-coverage-target: ci-coverage
	$(call ci_step,coverage-target,$(PYTHON) dv/coverage/report.py --check)

check_build = $(if $(filter $(1),$(BUILDS)),,$(error unknown build $(1), the builds are $(BUILDS)))

# slang waivers: useless-cast, because a width cast that one parameter set
# needs is the identity under another; case-redundant-default, because a
# unique case keeps its default arm so that an unlisted state value never
# leaves a signal unassigned
SLANG_WAIVERS := -Wno-useless-cast -Wno-case-redundant-default

lint: $(addprefix lint-,$(BUILDS))
lint-%:
	$(call check_build,$*)
	verilator --lint-only -Wall rtl/lint_waivers.vlt $(addprefix -F ,$(DESIGN_LISTS) $(SIM_MACROS)) \
	  --top-module $(TOP) $(BUILD_$*)
	slang -q -Wextra $(SLANG_WAIVERS) -Werror $(addprefix -F ,$(DESIGN_LISTS) $(SIM_MACROS)) \
	  --top $(TOP) $(BUILD_$*)

elab: $(addprefix elab-,$(BUILDS))
elab-%:
	$(call check_build,$*)
	@mkdir -p build/elab/$*
	cd build/elab/$* && $(call syn_lint,$(TOP),$(BUILD_$*),$(DESIGN_LISTS))

test: $(TEST_ORDER)
	@$(PYTHON) dv/check_results.py $(TEST_RUNS)

# line, branch and cover point hits of every Verilator run, merged into
# build/coverage; coverage-target then compares them with the targets
coverage: $(VERILATOR_RUNS)
	@$(PYTHON) dv/coverage/report.py $^

coverage-target:
	@$(PYTHON) dv/coverage/report.py --check

# one synthesis at a time, each on SYN_THREADS threads
.NOTPARALLEL: synth
synth: $(addprefix synth-,$(BUILDS))
synth-%:
	$(call check_build,$*)
	@rm -rf build/syn/$* && mkdir -p build/syn/$*
	$(call syn_run,build/syn/$*,$(BUILD_$*))
	@python3 syn/report.py build/syn/$* > build/syn/$*/summary.txt; \
	  status=$$?; cat build/syn/$*/summary.txt; exit $$status

model:
	bash dv/protocol/run_models.sh

clean:
	rm -rf build/test build/verilator build/elab build/syn build/pnr build/netlist build/pycache build/coverage build/ci

# one-line faults from dv/mutants/mutants.csv, each run on its own copy of the
# tree in build/mutants/ after its test has passed on the unmutated tree
MUTANTS_RUN = $(PYTHON) dv/mutants/run.py --venv $(abspath $(VENV)) --sim $(MUTANT_SIM) --jobs 4 --seed $(SEED)

.PHONY: mutants
mutants:
	$(MUTANTS_RUN)

include dv/soak.mk
