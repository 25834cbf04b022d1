# Demodulator datapath test: correlator bank, demodulator and decode path on the channel model's words

RX_DEMOD_DIR := $(BUILD)/rx_demod
RX_DEMOD_BIN := $(RX_DEMOD_DIR)/Val_rx_demod_tb
RX_DEMOD_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+31

# Packages first, then the bank, the demodulator and the decoders
RX_DEMOD_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv rtl/rx/al_rx_demod_pkg.sv \
	rtl/rx/al_rx_rs_pkg.sv rtl/al_ram_sp.sv \
	$(filter-out rtl/rx/al_rx_corr_bank_pkg.sv,$(sort $(wildcard rtl/rx/al_rx_corr_bank*.sv))) \
	rtl/rx/al_rx_mul_split.sv rtl/rx/al_rx_demod_bursts.sv rtl/rx/al_rx_demod_rake.sv rtl/rx/al_rx_demod_mac.sv \
	rtl/rx/al_rx_demod_post.sv rtl/rx/al_rx_demod.sv \
	rtl/rx/al_rx_rs_bm.sv rtl/rx/al_rx_rs_chien.sv rtl/rx/al_rx_rs_dec.sv \
	rtl/rx/al_rx_viterbi_trellis.sv rtl/rx/al_rx_viterbi.sv \
	rtl/rx/al_rx_deframe.sv rtl/rx/al_rx_decode.sv
RX_DEMOD_BENCH := dv/rx_demod/al_rx_demod_tb.sv dv/rx_demod/tb_demod.cpp

# Expected values come from the channel model's truth and the transmitter's model
$(RX_DEMOD_BIN): $(RX_DEMOD_RTL) $(RX_DEMOD_BENCH) dv/rx_demod/waivers.vlt dv/cov/coverage_dump.h \
		$(RX_CHANNEL_LIB) $(MODEL_LIB) dv/rx_channel/channel.h $(MODEL_HDR)
	@mkdir -p $(RX_DEMOD_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique \
	  -CFLAGS "$(CXXOPT) -std=c++17 -I$(CURDIR)/dv/rx_channel -I$(CURDIR)/dv/model" \
	  -LDFLAGS "$(CURDIR)/$(RX_CHANNEL_LIB) $(CURDIR)/$(MODEL_LIB)" \
	  --top-module al_rx_demod_tb --Mdir $(RX_DEMOD_DIR) -o Val_rx_demod_tb \
	  dv/rx_demod/waivers.vlt $(RX_DEMOD_RTL) $(RX_DEMOD_BENCH)

.PHONY: rx-demod-build test-rx-demod test-rx-demod-sweep
# Both test targets can start at once, so the build is serialised by a lock
rx-demod-build:
	@mkdir -p $(RX_DEMOD_DIR)
	flock $(RX_DEMOD_DIR).lock $(MAKE) --no-print-directory $(RX_DEMOD_BIN)

test-rx-demod: rx-demod-build
	$(RX_DEMOD_BIN) $(RX_DEMOD_RUN_ARGS)

TESTS += test-rx-demod

# Random frames over every mode and offset, one shard a job
RX_DEMOD_SWEEP ?= 200
RX_DEMOD_SHARDS ?= $(JOBS)
test-rx-demod-sweep: rx-demod-build
	sh dv/rx_demod/run_sweep.sh $(RX_DEMOD_BIN) $(RX_DEMOD_DIR) $(RX_DEMOD_SHARDS) $(RX_DEMOD_SWEEP) 7 \
		"$(RX_DEMOD_RUN_ARGS)"

TESTS += test-rx-demod-sweep

# Design read of the demodulator as synthesis sees it, outside the test list
RX_DEMOD_UNIT := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_corr_bank_pkg.sv rtl/rx/al_rx_demod_pkg.sv \
	rtl/rx/al_rx_mul_split.sv rtl/rx/al_rx_demod_bursts.sv rtl/rx/al_rx_demod_rake.sv rtl/rx/al_rx_demod_mac.sv \
	rtl/rx/al_rx_demod_post.sv rtl/rx/al_rx_demod.sv

.PHONY: elab-rx-demod
elab-rx-demod:
	@mkdir -p $(RX_DEMOD_DIR)
	@printf '%s\n' $(RX_DEMOD_UNIT) > $(RX_DEMOD_DIR)/demod.f
	$(call ELAB_CHECK,al_rx_demod,$(RX_DEMOD_DIR)/demod.f,syn/macros.v)
