# SymbiYosys runs of dv/formal/, each in its own folder of build/formal/;
# a run passes only if SymbiYosys reports PASS
#
# the runs share the sub-make's job slots, which SymbiYosys also takes for
# each solver it starts, so no more than FORMAL_JOBS solvers run at once
FORMAL_JOBS ?= 4

FORMAL_RUNS := neighbor_reorder neighbor_reorder_facts feature_cache_bank \
               feature_cache_bank_data rd_mgr_feature rd_mgr_descriptor \
               rd_mgr_five_clients sampler_gen sampler_picks pick_queue
FORMAL_COVER_RUNS := neighbor_reorder_cover feature_cache_bank_cover sampler_picks_cover

formal_job_rd_mgr_feature := dv/formal/abx_axi_rd_mgr.sby feature
formal_job_rd_mgr_descriptor := dv/formal/abx_axi_rd_mgr.sby descriptor
formal_job_rd_mgr_five_clients := dv/formal/abx_axi_rd_mgr.sby five_clients
formal_job_sampler_gen := dv/formal/abx_sampler_gen.sby
formal_job_sampler_picks := dv/formal/abx_sampler.sby prove
formal_job_sampler_picks_cover := dv/formal/abx_sampler.sby cover
formal_job_pick_queue := dv/formal/abx_fifo.sby
formal_job_neighbor_reorder := dv/formal/abx_neighbor_reorder.sby prove
formal_job_neighbor_reorder_facts := dv/formal/abx_neighbor_reorder.sby facts
formal_job_neighbor_reorder_cover := dv/formal/abx_neighbor_reorder.sby cover
formal_job_feature_cache_bank := dv/formal/abx_feature_cache_bank.sby prove
formal_job_feature_cache_bank_data := dv/formal/abx_feature_cache_bank.sby data
formal_job_feature_cache_bank_cover := dv/formal/abx_feature_cache_bank.sby cover

.PHONY: formal formal-cover $(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_COVER_RUNS))

# every run goes on when another fails, then each one's status and time are
# printed
define formal_summary
	@status=0; for run in $(1); do \
	  result=$$(head -n 1 build/formal/$$run/status 2>/dev/null); \
	  seconds=$$(cat build/formal/$$run.seconds 2>/dev/null); \
	  echo "formal $$run: $${result:-no status} ($${seconds:-?} s)"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done; exit $$status
endef

formal:
	@rm -rf $(addprefix build/formal/,$(FORMAL_RUNS)) && mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	$(call formal_summary,$(FORMAL_RUNS))

formal-cover:
	@rm -rf $(addprefix build/formal/,$(FORMAL_COVER_RUNS)) && mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_COVER_RUNS)) || true
	$(call formal_summary,$(FORMAL_COVER_RUNS))

# abc can hang under a long TMPDIR. the recipe is marked recursive so that
# SymbiYosys sees the job slots.
$(addprefix formal-,$(FORMAL_RUNS) $(FORMAL_COVER_RUNS)): formal-%:
	@mkdir -p build/formal
	+@start=$$(date +%s); \
	  TMPDIR=/tmp sby -f -d build/formal/$* $(formal_job_$*) > build/formal/$*.log 2>&1; \
	  result=$$?; echo $$(( $$(date +%s) - start )) > build/formal/$*.seconds; exit $$result
