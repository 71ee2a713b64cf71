# the register header against the register tables of the specification
TEST_RUNS += build/test/regs_header/pytest
.PHONY: build/test/regs_header/pytest test-regs_header
build/test/regs_header/pytest:
	@rm -rf $@ && mkdir -p $@
	@cd $@ && PYTHONPYCACHEPREFIX=$(CURDIR)/build/pycache \
	  $(PYTHON) -m pytest -q -p no:cacheprovider --junitxml=results.xml $(CURDIR)/dv/regs \
	  > log 2>&1; echo $$? > exit_code; times > cpu
	@$(PYTHON) dv/check_results.py --run $@
test-regs_header: build/test/regs_header/pytest
	@$(PYTHON) dv/check_results.py $^
