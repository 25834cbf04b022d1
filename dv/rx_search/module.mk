# Preamble search and acquisition tests

RX_SEARCH_DIR := $(BUILD)/rx_search
RX_SEARCH_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv rtl/al_ram_sp.sv rtl/rx/al_rx_search_stage.sv \
	rtl/rx/al_rx_search_wht.sv rtl/rx/al_rx_search.sv rtl/rx/al_rx_acq.sv $(shell cat dv/models/models.f)
RX_SEARCH_BENCH := dv/rx_search/al_rx_search_tb.sv dv/rx_search/tb_search.cpp
RX_SEARCH_BIN := $(RX_SEARCH_DIR)/Val_rx_search_tb
RX_SEARCH_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+17

# Both units under one bench top, linked with the reference model for the preamble symbols
$(RX_SEARCH_BIN): $(RX_SEARCH_RTL) $(RX_SEARCH_BENCH) dv/rx_search/waivers.vlt dv/cov/coverage_dump.h \
		$(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(RX_SEARCH_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/model" \
	  -LDFLAGS "$(CURDIR)/$(MODEL_LIB)" \
	  --top-module al_rx_search_tb --Mdir $(RX_SEARCH_DIR) -o Val_rx_search_tb \
	  dv/rx_search/waivers.vlt $(RX_SEARCH_RTL) $(RX_SEARCH_BENCH)

.PHONY: test-rx-search
test-rx-search: $(RX_SEARCH_BIN)
	$(RX_SEARCH_BIN) $(RX_SEARCH_RUN_ARGS)

TESTS += test-rx-search

# The transform rules of the specification against direct correlation, in Python
.PHONY: test-rx-search-py
test-rx-search-py:
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/rx_search/check_transform.py

TESTS += test-rx-search-py

# Acquisition figures of the float model on the channel's samples; minutes at the default counts, so not in CI
RX_ACQ_MODEL := $(RX_SEARCH_DIR)/acq_model
ACQ_MODEL_ARGS ?= beacons=200 noise=200

$(RX_ACQ_MODEL): dv/rx_search/acq_model.cpp dv/rx_channel/channel.h $(RX_CHANNEL_LIB) $(MODEL_LIB) $(MODEL_HDR)
	@mkdir -p $(RX_SEARCH_DIR)
	$(CXX) $(RX_CHANNEL_CXXFLAGS) $< $(RX_CHANNEL_LIB) $(MODEL_LIB) -o $@

.PHONY: rx-acq-figures
rx-acq-figures: $(RX_ACQ_MODEL)
	$(RX_ACQ_MODEL) $(ACQ_MODEL_ARGS)
