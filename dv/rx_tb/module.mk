# Receiver top-level tests

RX_TOP_DIR := $(BUILD)/rx_tb
RX_TOP_BIN := $(RX_TOP_DIR)/Val_uwb_rx
RX_TOP_F ?= rtl/al_uwb_rx.f
RX_TOP_SRC := dv/rx_tb/rx_bench.cpp dv/rx_tb/rx_sources.cpp dv/rx_tb/rx_host.cpp dv/rx_tb/rx_cases.cpp \
	dv/rx_tb/rx_status.cpp dv/rx_tb/rx_hostcases.cpp dv/rx_tb/rx_link.cpp dv/rx_tb/rx_main.cpp \
	dv/rx_channel/channel.cpp
RX_TOP_SRC += dv/rx_tb/rx_covercases.cpp dv/rx_tb/rx_synccases.cpp dv/rx_tb/rx_edgecases.cpp
RX_TOP_SRC += dv/rx_tb/rx_resetcases.cpp dv/rx_tb/rx_lockcases.cpp
RX_TOP_SRC += dv/rx_tb/rx_pollwatch.cpp dv/rx_tb/rx_pollcases.cpp
RX_TOP_SRC += dv/rx_tb/rx_buscases.cpp
RX_TOP_HDR := dv/rx_tb/rx_bench.h dv/rx_tb/rx_sources.h dv/rx_tb/rx_host.h dv/rx_tb/rx_cases.h \
	dv/rx_channel/channel.h dv/ahb/ahb_bfm.h sw/al_uwb_rx_regs.h dv/cov/coverage_dump.h dv/common/case_log.h \
	dv/common/case_run.h dv/common/rx_names.h dv/common/bus_cases.h dv/rx_tb/rx_pollwatch.h
RX_TOP_RTL := $(shell cat $(RX_TOP_F) dv/models/models.f 2>/dev/null)
RX_TOP_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# Link figures and curves outside CI: beacons at 8 dB, 512-chip 124.8 MHz beacons at each offset
# limit, 1,024-symbol-preamble beacons in that mode, two-path beacons, noise-only windows,
# and curve beacons at each Eb/N0 point
LINK_BEACONS ?= 1000
LINK_EDGE ?= 100
LINK_LONG ?= 200
LINK_TWO_PATH ?= 1000
LINK_NOISE ?= 1000
LINK_SHARDS ?= $(JOBS)
LINK_ARGS ?=
CURVE_BEACONS ?= 200
CURVE_EBN0 ?= 4,6,8,10,12

# A missing file list fails the build, and with it the target
$(RX_TOP_BIN): $(RX_TOP_F) dv/models/models.f $(RX_TOP_RTL) $(RX_HOST_CHECKS) $(RX_TOP_SRC) $(RX_TOP_HDR) \
		$(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(RX_TOP_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique \
		-CFLAGS "$(CXXOPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/rx_channel -I$(CURDIR)/dv/rx_tb -I$(CURDIR)/sw" \
		-LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
		--top-module al_uwb_rx --Mdir $(RX_TOP_DIR) -o Val_uwb_rx \
		-f $(RX_TOP_F) -f dv/models/models.f $(RX_HOST_CHECKS) $(RX_TOP_SRC)

# Both targets can start at once, so the build is serialised by a lock
.PHONY: rx-top-build test-rx-top test-rx-link
rx-top-build:
	@mkdir -p $(RX_TOP_DIR)
	flock $(RX_TOP_DIR).lock $(MAKE) --no-print-directory $(RX_TOP_BIN)

# Directed cases, one process each, JOBS at a time. The cases that fail and
# stand in the known-issues list run under test-rx-top-known.
RX_TOP_KNOWN := first_path_tap_0 sync_first_path_full_sum loop_step_0p03

test-rx-top: rx-top-build
	SKIP="$(RX_TOP_KNOWN)" sh dv/tb/run_top.sh $(RX_TOP_BIN) $(RX_TOP_DIR) $(JOBS) "$(RX_TOP_ARGS)"

.PHONY: test-rx-top-known
test-rx-top-known: rx-top-build
	ONLY="$(RX_TOP_KNOWN)" sh dv/tb/run_top.sh $(RX_TOP_BIN) $(RX_TOP_DIR) $(JOBS) "$(RX_TOP_ARGS)"

# Link figures in shards; hours at the full counts, so not in CI
test-rx-link: rx-top-build
	sh dv/rx_tb/run_link.sh link $(RX_TOP_BIN) $(RX_TOP_DIR) $(JOBS) $(LINK_SHARDS) "$(RX_TOP_ARGS) $(LINK_ARGS)" \
		$(LINK_BEACONS) $(LINK_EDGE) $(LINK_TWO_PATH) $(LINK_NOISE) $(LINK_LONG)

# Frame-error and timestamp curves over Eb/N0, tables in the build folder; hours, so not in CI
.PHONY: test-rx-curves
test-rx-curves: rx-top-build
	sh dv/rx_tb/run_link.sh curves $(RX_TOP_BIN) $(RX_TOP_DIR) $(JOBS) $(LINK_SHARDS) "$(RX_TOP_ARGS) $(LINK_ARGS)" \
		$(CURVE_BEACONS) $(CURVE_EBN0)

TESTS += test-rx-top test-rx-top-known
