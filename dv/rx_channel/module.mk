# Receiver channel model
#
# Receiver benches link the model through these variables:
#   RX_CHANNEL_INC   include flags for channel.h and al_model.h
#   RX_CHANNEL_LIB   static library of the channel model, built by the rules below
#   RX_CHANNEL_CLI   command line that writes a frame's ADC words to a text file

RX_CHANNEL_DIR := $(BUILD)/rx_channel
RX_CHANNEL_INC := -Idv/rx_channel $(MODEL_INC)
RX_CHANNEL_OBJ := $(RX_CHANNEL_DIR)/channel.o
RX_CHANNEL_LIB := $(RX_CHANNEL_DIR)/libal_channel.a
RX_CHANNEL_CLI := $(RX_CHANNEL_DIR)/channel_cli
RX_CHANNEL_TEST := $(RX_CHANNEL_DIR)/tb_channel
RX_CHANNEL_CXXFLAGS := -std=c++17 $(CXXOPT) -Wall -Wextra $(RX_CHANNEL_INC)
RX_CHANNEL_PY_DIR := $(RX_CHANNEL_DIR)/py

$(RX_CHANNEL_OBJ): dv/rx_channel/channel.cpp dv/rx_channel/channel.h $(MODEL_HDR)
	@mkdir -p $(RX_CHANNEL_DIR)
	$(CXX) $(RX_CHANNEL_CXXFLAGS) -c $< -o $@

$(RX_CHANNEL_LIB): $(RX_CHANNEL_OBJ)
	rm -f $@
	$(AR) rcs $@ $^

$(RX_CHANNEL_CLI): dv/rx_channel/channel_cli.cpp dv/rx_channel/channel.h $(RX_CHANNEL_LIB) $(MODEL_LIB)
	$(CXX) $(RX_CHANNEL_CXXFLAGS) $< $(RX_CHANNEL_LIB) $(MODEL_LIB) -o $@

$(RX_CHANNEL_TEST): dv/rx_channel/tb_channel.cpp dv/rx_channel/channel.h $(RX_CHANNEL_LIB) $(MODEL_LIB)
	$(CXX) $(RX_CHANNEL_CXXFLAGS) $< $(RX_CHANNEL_LIB) $(MODEL_LIB) -o $@

.PHONY: rx-channel test-rx-channel test-rx-channel-py
# Several test targets start at once, so the build is serialised by a lock
rx-channel:
	@mkdir -p $(RX_CHANNEL_DIR)
	flock $(RX_CHANNEL_DIR).lock $(MAKE) --no-print-directory $(RX_CHANNEL_LIB) $(RX_CHANNEL_CLI) $(RX_CHANNEL_TEST) $(MODEL_CLI)

# Self-checks of the C++ model
test-rx-channel: rx-channel
	$(RX_CHANNEL_TEST)

# Independent NumPy waveform against the command line's samples
test-rx-channel-py: rx-channel
	@mkdir -p $(RX_CHANNEL_PY_DIR)
	CHANNEL_CLI=$(RX_CHANNEL_CLI) MODEL_CLI=$(MODEL_CLI) WORK_DIR=$(RX_CHANNEL_PY_DIR) PYTHONDONTWRITEBYTECODE=1 \
	  $(PYTHON) dv/rx_channel/check_channel.py

TESTS += test-rx-channel test-rx-channel-py
