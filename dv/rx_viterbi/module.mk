# Viterbi decoder unit test

RX_VITERBI_DIR := $(BUILD)/rx_viterbi
RX_VITERBI_BIN := $(RX_VITERBI_DIR)/Val_rx_viterbi
RX_VITERBI_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+17
RX_VITERBI_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_viterbi_trellis.sv rtl/rx/al_rx_viterbi.sv

# Package constants serve every unit, so the bench does not list the unused ones
$(RX_VITERBI_BIN): $(RX_VITERBI_RTL) dv/rx_viterbi/tb_viterbi.cpp dv/rx_viterbi/viterbi_ref.h dv/common/pair_bench.h \
		dv/cov/coverage_dump.h
	@mkdir -p $(RX_VITERBI_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/rx_viterbi" \
	  --top-module al_rx_viterbi --Mdir $(RX_VITERBI_DIR) -o Val_rx_viterbi \
	  $(RX_VITERBI_RTL) dv/rx_viterbi/tb_viterbi.cpp

.PHONY: test-rx-viterbi
test-rx-viterbi: $(RX_VITERBI_BIN)
	$(RX_VITERBI_BIN) $(RX_VITERBI_RUN_ARGS)

TESTS += test-rx-viterbi
