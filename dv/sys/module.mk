# Tag system test: transmitter and receiver on one bus and one time

SYS_DIR := $(BUILD)/sys
SYS_BIN := $(SYS_DIR)/Val_sys_tb
SYS_SRC := dv/sys/sys_bench.cpp dv/sys/sys_firmware.cpp dv/sys/sys_main.cpp dv/sys/sys_poll.cpp \
	dv/rx_tb/rx_sources.cpp dv/rx_channel/channel.cpp
SYS_HDR := dv/sys/sys_bench.h dv/sys/sys_firmware.h dv/sys/sys_poll.h dv/rx_tb/rx_sources.h dv/rx_channel/channel.h \
	sw/al_uwb_tx_regs.h sw/al_uwb_rx_regs.h dv/cov/coverage_dump.h dv/ahb/ahb_bfm.h dv/common/case_log.h \
	dv/common/case_run.h
SYS_F := rtl/al_uwb_tx.f rtl/al_uwb_rx.f dv/models/models.f
SYS_RTL := $(shell cat $(SYS_F) 2>/dev/null | awk '!seen[$$0]++')
SYS_ARGS := +verilator+rand+reset+2 +verilator+seed+11 --coef $(COEF_TABLE)

# Both blocks share the package, the RAM wrapper and the bus slave, so each file is listed once
$(SYS_BIN): $(SYS_F) $(SYS_RTL) dv/sys/al_sys_tb.sv $(SYS_SRC) $(SYS_HDR) $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(SYS_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique \
		-CFLAGS "$(CXXOPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/rx_channel -I$(CURDIR)/dv/rx_tb \
		-I$(CURDIR)/dv/sys -I$(CURDIR)/sw" \
		-LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
		--top-module al_sys_tb --Mdir $(SYS_DIR) -o Val_sys_tb \
		$(SYS_RTL) dv/sys/al_sys_tb.sv $(SYS_SRC)

# Each case in its own process, JOBS at a time
.PHONY: test-sys
test-sys: $(SYS_BIN)
	sh dv/tb/run_top.sh $(SYS_BIN) $(SYS_DIR) $(JOBS) "$(SYS_ARGS)"

TESTS += test-sys
