# Top-level tests

TB_DIR := $(BUILD)/tb
TB_BIN := $(TB_DIR)/Val_uwb_tx
TB_SRC := dv/tb/bench.cpp dv/tb/directed.cpp dv/tb/modes.cpp dv/tb/random.cpp dv/tb/meet.cpp dv/tb/regs.cpp dv/tb/response.cpp dv/tb/main.cpp
TB_SRC += dv/tb/bus.cpp
TB_HDR := dv/tb/bench.h dv/tb/tests.h dv/ahb/ahb_bfm.h dv/common/tx_regs.h dv/common/case_run.h sw/al_uwb_tx_regs.h
TB_HDR += dv/common/bus_cases.h
TB_RTL := $(shell cat rtl/al_uwb_tx.f dv/models/models.f 2>/dev/null)
TB_ARGS := +verilator+rand+reset+2 --coef $(COEF_TABLE) --build $(TB_DIR)
TB_RANDOM_SEEDS := $(shell seq 1001 1016)
TB_RANDOM_FRAMES := 125

$(TB_BIN): $(TB_RTL) rtl/al_uwb_tx.f dv/models/models.f $(TB_SRC) $(TB_HDR) $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(TB_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique \
		-CFLAGS "$(CXXOPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb" \
		-LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
		--top-module al_uwb_tx --Mdir $(TB_DIR) -o Val_uwb_tx \
		-f rtl/al_uwb_tx.f -f dv/models/models.f $(TB_SRC)

# Both targets can start at once, so the build is serialised by a lock
.PHONY: tb-build test-top test-top-random test-top-modes
tb-build:
	@mkdir -p $(TB_DIR)
	flock $(TB_DIR).lock $(MAKE) --no-print-directory $(TB_BIN)

# Directed tests run one process each, JOBS at a time. Remove the SQNR dump first, so that
# make sqnr never measures the dump of an earlier run.
test-top: tb-build
	rm -f $(SQNR_DUMP)
	sh dv/tb/run_top.sh $(TB_BIN) $(TB_DIR) $(JOBS) "$(TB_ARGS) +verilator+seed+5"

# Seeds run as separate processes, JOBS at a time
test-top-random: tb-build
	sh dv/tb/run_random.sh $(TB_BIN) $(TB_DIR) $(JOBS) $(TB_RANDOM_FRAMES) "$(TB_ARGS)" $(TB_RANDOM_SEEDS)

# Test-mode cases alone, in one process, for the mutants of the test-mode unit
TB_MODE_TESTS := cw pn repeat_on_time repeat_late repeat_owned_buffer repeat_flush repeat_abort \
	repeat_exit_armed repeat_interval repeat_stop_sweep reset_modes pn_stop_sweep_early pn_stop_sweep_steady repeat_release_behind_flush

test-top-modes: tb-build
	$(TB_BIN) $(TB_ARGS) +verilator+seed+5 $(addprefix --test ,$(TB_MODE_TESTS))

# Response cases alone, in one process, for the mutants of the trigger latch
TB_RESPONSE_TESTS := response_boundary response_cancel response_latch response_busy response_refused_modes \
	response_block_limits response_queue_order response_abort_flush response_time_load response_reset \
	response_random_1

.PHONY: test-top-response
test-top-response: tb-build
	$(TB_BIN) $(TB_ARGS) +verilator+seed+5 $(addprefix --test ,$(TB_RESPONSE_TESTS))

TESTS += test-top test-top-random
