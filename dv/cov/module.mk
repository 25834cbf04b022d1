# Line and branch coverage

COV_DIR := $(BUILD)/cov
# Split the generated functions, or the compiler spends many minutes on the one that declares the points
COV_VERILATE := verilator --coverage-line --output-split-cfuncs 1000
# Two seeds whose schedules hold a reset, which the random runner requires
COV_SEEDS := 1001 1003

# Transmitter tests, the names their benches write under, and their build folders
COV_TESTS := test-host test-fctrl test-gearbox test-preamble test-rs test-coding test-shaper test-sched test-sts test-slot \
	test-top test-top-random
COV_BENCHES := host fctrl gearbox preamble rs coding shaper sched sts slot top
COV_BUILDS = $(patsubst $(BUILD)/%,$(COV_DIR)/%,$(HOST_DIR) $(FCTRL_DIR) $(GEARBOX_BUILD) $(CODING_DIR) \
	$(SHAPER_BUILD) $(SCHED_BUILD) $(STS_BUILD) $(SLOT_DIR) $(TB_DIR))

# Receiver tests, the system test among them, with their benches and build folders
COV_RX_TESTS := test-rx-top test-sys test-rx-demod test-rx-sync test-rx-decode test-rx-search test-rx-bank test-rx-rs \
	test-rx-viterbi test-rx-host
COV_RX_BENCHES := rx_top sys rx_demod rx_sync rx-decode rx_search rx_bank rx_rs rx-viterbi rx_host
COV_RX_BUILDS = $(patsubst $(BUILD)/%,$(COV_DIR)/%,$(RX_TOP_DIR) $(SYS_DIR) $(RX_DEMOD_DIR) $(RX_SYNC_DIR) \
	$(RX_DECODE_DIR) $(RX_SEARCH_DIR) $(RX_BANK_DIR) $(RX_RS_DIR) $(RX_VITERBI_DIR) $(RX_HOST_DIR))

# Each area's own rules build and run its tests again, with coverage counters, under $(COV_DIR).
# Both blocks' tests run in one pass, the receiver's slow top-level build first.
# A failed test still leaves its counts, so both reports run either way and count the failure.
# The tests' make writes its exit status to a file, because the pipe into tee would hide it.
coverage:
	@rm -rf $(COV_DIR)/data $(COV_DIR)/rx $(COV_DIR)/tests.status
	@mkdir -p $(COV_DIR)/data
	@echo "coverage: tests on a coverage build in $(COV_DIR)"
	@{ AL_COVERAGE_DIR=$(CURDIR)/$(COV_DIR)/data $(MAKE) --no-print-directory BUILD=$(COV_DIR) \
		SIM_VERILATE="$(COV_VERILATE)" TB_RANDOM_SEEDS="$(COV_SEEDS)" coverage-tests \
		COV_RUN_TESTS="$(COV_RX_TESTS) $(COV_TESTS)"; echo $$? > $(COV_DIR)/tests.status; } | tee $(COV_DIR)/tests.log; \
	tests_status=$$(cat $(COV_DIR)/tests.status); \
	status=0; \
	$(PYTHON) dv/cov/coverage.py --title al_uwb_tx --data $(COV_DIR)/data --out $(COV_DIR) --filelist $(RTL_F) \
		--exclusions dv/cov/exclusions.txt --benches "$(COV_BENCHES)" --builds "$(COV_BUILDS)" \
		--tests "$(COV_TESTS)" --tests-log $(COV_DIR)/tests.log --tests-status "$$tests_status" || status=1; \
	$(PYTHON) dv/cov/coverage.py --title al_uwb_rx --data $(COV_DIR)/data --out $(COV_DIR)/rx --filelist $(RX_RTL_F) \
		--prefix rtl/rx/ --exclusions dv/cov/exclusions_rx.txt --benches "$(COV_RX_BENCHES)" \
		--builds "$(COV_RX_BUILDS)" --tests "$(COV_RX_TESTS)" --tests-log $(COV_DIR)/tests.log \
		--tests-status "$$tests_status" || status=1; \
	exit $$status

# Run inside the coverage make, where BUILD is the coverage folder.
# Plain Verilator makes only the last folder of --Mdir, so the parents are made here.
COV_RUN_TESTS ?= $(COV_TESTS)

.PHONY: coverage-tests
coverage-tests: model-lib rx-channel
	@mkdir -p $(GEARBOX_BUILD) $(SHAPER_BUILD) $(dir $(SCHED_BUILD))
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs \
		--fanout "$(FANOUT)" $(COV_RUN_TESTS)
