# Line and branch coverage

COV_DIR := $(BUILD)/cov
COV_VERILATE := verilator --coverage-line
COV_TESTS := test-host test-fctrl test-gearbox test-preamble test-rs test-coding test-shaper test-sched test-sts test-slot \
	test-top test-top-random
COV_BENCHES := host fctrl gearbox preamble rs coding shaper sched sts slot top
COV_SEEDS := 1001 1002

# Each area's own rules build and run its tests again, with coverage counters, under $(COV_DIR).
# A failed test still leaves its counts, so the report runs either way and counts the failure.
coverage:
	@rm -rf $(COV_DIR)/data
	@mkdir -p $(COV_DIR)/data
	@echo "coverage: tests on a coverage build in $(COV_DIR)"
	@status=0; \
	AL_COVERAGE_DIR=$(CURDIR)/$(COV_DIR)/data $(MAKE) --no-print-directory BUILD=$(COV_DIR) \
		SIM_VERILATE="$(COV_VERILATE)" TB_RANDOM_SEEDS="$(COV_SEEDS)" coverage-tests || status=1; \
	$(PYTHON) dv/cov/coverage.py --data $(COV_DIR)/data --out $(COV_DIR) --filelist $(RTL_F) \
		--exclusions dv/cov/exclusions.txt --benches "$(COV_BENCHES)" --tests-status $$status

# Run inside the coverage make, where BUILD is the coverage folder.
# Plain Verilator makes only the last folder of --Mdir, so the parents are made here.
.PHONY: coverage-tests
coverage-tests:
	@mkdir -p $(GEARBOX_BUILD) $(SHAPER_BUILD) $(dir $(SCHED_BUILD))
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs $(COV_TESTS)
