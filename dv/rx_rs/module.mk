# RS decoder tests

RX_RS_DIR := $(BUILD)/rx_rs
RX_RS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+17
RX_RS_VECTOR_COUNT := 3000

# Receiver package first, then the decoder's own package and modules
RX_RS_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/al_ram_sp.sv \
	$(wildcard rtl/rx/al_rx_rs_pkg.sv) \
	$(filter-out rtl/rx/al_rx_rs_pkg.sv,$(sort $(wildcard rtl/rx/al_rx_rs_*.sv)))

# Decoder against the bench's own bounded-distance decoder
$(RX_RS_DIR)/Val_rx_rs_dec: $(RX_RS_RTL) dv/rx_rs/tb_rs_dec.cpp dv/rx_rs/rs_ref.h dv/common/pair_bench.h \
		dv/cov/coverage_dump.h
	@mkdir -p $(RX_RS_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/rx_rs" \
		--top-module al_rx_rs_dec --prefix Val_rx_rs_dec --Mdir $(RX_RS_DIR) -o Val_rx_rs_dec \
		$(RX_RS_RTL) dv/rx_rs/tb_rs_dec.cpp

# Reference decoder's vectors, checked by the Python libraries
$(RX_RS_DIR)/rs_vectors: dv/rx_rs/rs_vectors.cpp dv/rx_rs/rs_ref.h
	@mkdir -p $(RX_RS_DIR)
	$(CXX) -std=c++17 $(CXXOPT) -Wall -Wextra -Idv/rx_rs $< -o $@

.PHONY: test-rx-rs test-rx-rs-py
test-rx-rs: $(RX_RS_DIR)/Val_rx_rs_dec
	$< $(RX_RS_RUN_ARGS)

test-rx-rs-py: $(RX_RS_DIR)/rs_vectors
	$< $(RX_RS_VECTOR_COUNT) $(RX_RS_DIR)/vectors.txt
	$(PYTHON) dv/rx_rs/check_rs_ref.py $(RX_RS_DIR)/vectors.txt

TESTS += test-rx-rs test-rx-rs-py
