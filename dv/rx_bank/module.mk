# Correlator bank tests

RX_BANK_DIR := $(BUILD)/rx_bank
RX_BANK_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv \
	$(filter-out rtl/rx/al_rx_corr_bank_pkg.sv,$(sort $(wildcard rtl/rx/al_rx_corr_bank*.sv)))
RX_BANK_BENCH := dv/rx_bank/al_rx_corr_bank_tb.sv dv/rx_bank/tb_bank.cpp
RX_BANK_BIN := $(RX_BANK_DIR)/Val_rx_corr_bank_tb
RX_BANK_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+23

# Bank under a bench top that flattens its structures, linked with the reference model for the codes
$(RX_BANK_BIN): $(RX_BANK_RTL) $(RX_BANK_BENCH) dv/rx_bank/waivers.vlt dv/cov/coverage_dump.h \
		$(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(RX_BANK_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/model" \
	  -LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
	  --top-module al_rx_corr_bank_tb --Mdir $(RX_BANK_DIR) -o Val_rx_corr_bank_tb \
	  dv/rx_bank/waivers.vlt $(RX_BANK_RTL) $(RX_BANK_BENCH)

.PHONY: rx-bank-build test-rx-bank test-rx-bank-py
# Both test targets can start at once, so the build is serialised by a lock
rx-bank-build:
	@mkdir -p $(RX_BANK_DIR)
	flock $(RX_BANK_DIR).lock $(MAKE) --no-print-directory $(RX_BANK_BIN)

test-rx-bank: rx-bank-build
	$(RX_BANK_BIN) $(RX_BANK_RUN_ARGS)

# The bench's expected values of every group, recomputed by numpy from the samples
test-rx-bank-py: rx-bank-build
	$(RX_BANK_BIN) $(RX_BANK_RUN_ARGS) --vectors $(RX_BANK_DIR)/vectors.txt > $(RX_BANK_DIR)/vectors.log
	$(PYTHON) dv/rx_bank/check_bank_ref.py $(RX_BANK_DIR)/vectors.txt

TESTS += test-rx-bank test-rx-bank-py

# Design read of the bank as synthesis sees it, outside the test list
.PHONY: elab-rx-bank
elab-rx-bank:
	@mkdir -p $(RX_BANK_DIR)
	@printf '%s\n' $(RX_BANK_RTL) > $(RX_BANK_DIR)/bank.f
	$(call ELAB_CHECK,al_rx_corr_bank,$(RX_BANK_DIR)/bank.f,syn/macros.v)
