# Decode path chain test

RX_DECODE_DIR := $(BUILD)/rx_decode
RX_DECODE_BIN := $(RX_DECODE_DIR)/Val_rx_decode
RX_DECODE_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+23

# Packages first, then the two decoders and the deframer
RX_DECODE_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/rx/al_rx_rs_pkg.sv rtl/al_ram_sp.sv \
	rtl/rx/al_rx_rs_bm.sv rtl/rx/al_rx_rs_chien.sv rtl/rx/al_rx_rs_dec.sv \
	rtl/rx/al_rx_viterbi_trellis.sv rtl/rx/al_rx_viterbi.sv \
	rtl/rx/al_rx_deframe.sv rtl/rx/al_rx_decode.sv

# Expected values come from the transmitter's model and the decoder benches' reference decoders
RX_DECODE_REF := dv/rx_decode/decode_ref.h dv/rx_viterbi/viterbi_ref.h dv/rx_rs/rs_ref.h dv/model/al_model.h

$(RX_DECODE_BIN): $(RX_DECODE_RTL) dv/rx_decode/tb_decode.cpp dv/common/pair_bench.h $(RX_DECODE_REF) \
		dv/cov/coverage_dump.h $(MODEL_LIB)
	@mkdir -p $(RX_DECODE_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
	  --x-initial unique --x-assign unique \
	  -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/rx_decode -I$(CURDIR)/dv/rx_viterbi -I$(CURDIR)/dv/rx_rs -I$(CURDIR)/dv/model" \
	  -LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
	  --top-module al_rx_decode --Mdir $(RX_DECODE_DIR) -o Val_rx_decode \
	  $(RX_DECODE_RTL) dv/rx_decode/tb_decode.cpp

.PHONY: test-rx-decode
test-rx-decode: $(RX_DECODE_BIN)
	$(RX_DECODE_BIN) $(RX_DECODE_RUN_ARGS)

TESTS += test-rx-decode
