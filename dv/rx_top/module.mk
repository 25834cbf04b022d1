# Receiver top: lint, design read, synthesis and sign-off

RX_TOP_NAME := al_uwb_rx
RX_RTL_F := rtl/al_uwb_rx.f
RX_SYNTH_DIR := $(BUILD)/syn_rx

.PHONY: lint-rx elab-rx synth-rx pnr-rx

# Lint the receiver with both tools
lint-rx:
	@echo "lint: verilator -Wall over $(RX_RTL_F)"
	verilator --lint-only -Wall --top-module $(RX_TOP_NAME) -f $(RX_RTL_F) -f $(MODELS_F) dv/lint/waivers.vlt
	@echo "lint: slang over $(RX_RTL_F)"
	slang --top $(RX_TOP_NAME) -f $(RX_RTL_F) -f $(MODELS_F) --error-limit 50

# Read the receiver as synthesis does
elab-rx:
	@echo "elab: design read of $(RX_TOP_NAME) with latch, loop and driver checks"
	$(call ELAB_CHECK,$(RX_TOP_NAME),$(RX_RTL_F),syn/macros.v)

# Synthesis of the receiver at the slow corner, beside the transmitter's results
synth-rx:
	@echo "synth: $(RX_TOP_NAME) into $(RX_SYNTH_DIR)"
	$(MAKE) --no-print-directory synth TOP=$(RX_TOP_NAME) RTL_F=$(RX_RTL_F) SYNTH_DIR=$(RX_SYNTH_DIR)
	@test -s $(RX_SYNTH_DIR)/$(RX_TOP_NAME).v || { echo "synth: no netlist in $(RX_SYNTH_DIR)"; exit 1; }

# Receiver's layout configuration and gate-level tests: the reset check, and the
# shortest clean-channel beacon of the top-level cases on the netlist
RX_PNR_VARS = TOP=$(RX_TOP_NAME) RTL_F=$(RX_RTL_F) SYNTH_DIR=$(RX_SYNTH_DIR) \
	LAYOUT_CONFIG=syn/config_rx.mk GATE_RESET_TB=dv/gate/tb_gate_reset_rx.sv \
	GATE_TOP_SRC="$(RX_TOP_SRC)" GATE_TOP_INCLUDES="dv/model dv/rx_channel dv/rx_tb sw" \
	GATE_TOP_ARGS="--test psdu_shortest"

# Sign-off of the receiver, in the same steps as the transmitter's
pnr-rx: $(MODEL_LIB)
	@echo "pnr: $(RX_TOP_NAME) in $(RX_SYNTH_DIR)"
	$(MAKE) --no-print-directory pnr-block $(RX_PNR_VARS)

# Single steps of it on the existing netlist: pnr-rx-gate, pnr-rx-layout, pnr-rx-equiv
pnr-rx-%: $(MODEL_LIB)
	$(MAKE) --no-print-directory pnr-$* $(RX_PNR_VARS)
