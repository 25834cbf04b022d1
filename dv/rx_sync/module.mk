# Preamble datapath tests: front, search, acquisition, correlator bank, channel estimate and SFD

RX_SYNC_DIR := $(BUILD)/rx_sync
RX_SYNC_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv rtl/al_ram_sp.sv \
	rtl/rx/al_rx_front.sv rtl/rx/al_rx_search_stage.sv rtl/rx/al_rx_search_wht.sv rtl/rx/al_rx_search.sv \
	rtl/rx/al_rx_acq.sv rtl/rx/al_rx_mul_split.sv $(shell cat dv/models/models.f) \
	$(filter-out rtl/rx/al_rx_corr_bank_pkg.sv,$(sort $(wildcard rtl/rx/al_rx_corr_bank*.sv))) \
	$(sort $(wildcard rtl/rx/al_rx_chest*.sv)) $(sort $(wildcard rtl/rx/al_rx_sfd*.sv))
RX_SYNC_BENCH := dv/rx_sync/al_rx_sync_tb.sv dv/rx_sync/tb_sync.cpp
RX_SYNC_BIN := $(RX_SYNC_DIR)/Val_rx_sync_tb
RX_SYNC_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+31

# The whole preamble path under one bench top, driven by the channel model
$(RX_SYNC_BIN): $(RX_SYNC_RTL) $(RX_SYNC_BENCH) dv/rx_sync/waivers.vlt dv/cov/coverage_dump.h \
		$(RX_CHANNEL_LIB) $(MODEL_LIB) dv/rx_channel/channel.h $(MODEL_HDR)
	@mkdir -p $(RX_SYNC_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique \
	  -CFLAGS "$(CXXOPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/rx_channel" \
	  -LDFLAGS "$(CURDIR)/$(RX_CHANNEL_LIB) $(CURDIR)/$(MODEL_LIB)" \
	  --top-module al_rx_sync_tb --Mdir $(RX_SYNC_DIR) -o Val_rx_sync_tb \
	  dv/rx_sync/waivers.vlt $(RX_SYNC_RTL) $(RX_SYNC_BENCH)

.PHONY: rx-sync-build test-rx-sync test-rx-sync-sweep test-rx-sync-edges test-rx-sync-estimate test-rx-sync-budget
# Its test targets can start at once, so the build is serialised by a lock
rx-sync-build:
	@mkdir -p $(RX_SYNC_DIR)
	flock $(RX_SYNC_DIR).lock $(MAKE) --no-print-directory $(RX_SYNC_BIN)

test-rx-sync: rx-sync-build
	$(RX_SYNC_BIN) $(RX_SYNC_RUN_ARGS)

# Random windows over every setting, outside the test list
test-rx-sync-sweep: rx-sync-build
	$(RX_SYNC_BIN) $(RX_SYNC_RUN_ARGS) --sweep

# The rake window's edge cases at eight arrival draws, the tap-31 case among them; listed as a known failure
test-rx-sync-edges: rx-sync-build
	$(RX_SYNC_BIN) $(RX_SYNC_RUN_ARGS) --edges 8

# Carrier estimate's error over 1,000 windows in the hardest mode at Eb/N0 8 dB, outside the test list
test-rx-sync-estimate: rx-sync-build
	$(RX_SYNC_BIN) $(RX_SYNC_RUN_ARGS) --estimate 1000 8

# Lock to first rake symbol in each payload mode at Eb/N0 8 dB, outside the test list
test-rx-sync-budget: rx-sync-build
	$(RX_SYNC_BIN) $(RX_SYNC_RUN_ARGS) --budget 100 8

TESTS += test-rx-sync test-rx-sync-edges

# Design read of the channel estimate and the SFD unit as synthesis sees them, outside the test list
RX_CHEST_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv rtl/al_ram_sp.sv \
	rtl/rx/al_rx_mul_split.sv $(sort $(wildcard rtl/rx/al_rx_chest*.sv))
RX_SFD_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv rtl/rx/al_rx_mul_split.sv \
	rtl/rx/al_rx_chest_cordic.sv rtl/rx/al_rx_chest_divider.sv $(sort $(wildcard rtl/rx/al_rx_sfd*.sv))

.PHONY: elab-rx-sync
elab-rx-sync:
	@mkdir -p $(RX_SYNC_DIR)
	@printf '%s\n' $(RX_CHEST_RTL) > $(RX_SYNC_DIR)/chest.f
	@printf '%s\n' $(RX_SFD_RTL) > $(RX_SYNC_DIR)/sfd.f
	$(call ELAB_CHECK,al_rx_chest,$(RX_SYNC_DIR)/chest.f,syn/macros.v)
	$(call ELAB_CHECK,al_rx_sfd,$(RX_SYNC_DIR)/sfd.f,syn/macros.v)
