# SymbiYosys runs of dv/formal/, each in its own folder of build/formal/;
# a run passes only if SymbiYosys reports PASS
FORMAL_JOBS ?= 2

FORMAL_RUNS := rd_mgr_feature rd_mgr_descriptor neighbor_reorder feature_cache_bank
formal_job_rd_mgr_feature := dv/formal/abx_axi_rd_mgr.sby feature
formal_job_rd_mgr_descriptor := dv/formal/abx_axi_rd_mgr.sby descriptor
formal_job_neighbor_reorder := dv/formal/abx_neighbor_reorder.sby
formal_job_feature_cache_bank := dv/formal/abx_feature_cache_bank.sby

.PHONY: formal $(addprefix formal-,$(FORMAL_RUNS))

# every run goes on when another fails, then each one's status is printed
formal:
	@rm -rf build/formal && mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(addprefix formal-,$(FORMAL_RUNS)) || true
	@status=0; for run in $(FORMAL_RUNS); do \
	  result=$$(head -n 1 build/formal/$$run/status 2>/dev/null); \
	  echo "formal $$run: $${result:-no status}"; \
	  case "$$result" in PASS*) ;; *) status=1 ;; esac; \
	done; exit $$status

# abc can hang under a long TMPDIR
$(addprefix formal-,$(FORMAL_RUNS)): formal-%:
	@mkdir -p build/formal
	TMPDIR=/tmp sby -f -d build/formal/$* $(formal_job_$*) > build/formal/$*.log 2>&1
