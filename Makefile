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
include dv/cocotb.mk
include dv/tests.mk
include $(sort $(wildcard dv/tests_*.mk))

.PHONY: all ci lint test elab model synth clean
all: ci

# every step runs, so one failure does not hide another
ci:
	@status=0; \
	$(MAKE) --no-print-directory lint || status=1; \
	$(MAKE) --no-print-directory elab || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	$(MAKE) --no-print-directory test || status=1; \
	exit $$status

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

# one synthesis at a time, each on SYN_THREADS threads
.NOTPARALLEL: synth
synth: $(addprefix synth-,$(BUILDS))
synth-%:
	$(call check_build,$*)
	@rm -rf build/syn/$* && mkdir -p build/syn/$*
	$(call syn_run,build/syn/$*,$(BUILD_$*))
	@python3 syn/report.py build/syn/$* > build/syn/$*/summary.txt; \
	  status=$$?; cat build/syn/$*/summary.txt; exit $$status

test: $(TEST_RUNS)
	@$(PYTHON) dv/check_results.py $^

model:
	bash dv/protocol/run_models.sh

clean:
	rm -rf build/test build/verilator build/elab build/syn build/pycache

# one-line faults from dv/mutants/mutants.csv, each run on its own copy of the
# tree in build/mutants/
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/run.py --venv $(abspath $(VENV)) --sim $(or $(SIM),$(SIM_MAIN)) --jobs 4
