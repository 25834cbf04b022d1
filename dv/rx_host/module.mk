# Receiver host port, window control and front bench

RX_HOST_DIR := $(BUILD)/rx_host
RX_HOST_BIN := $(RX_HOST_DIR)/Val_rx_host_tb
RX_HOST_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+23
RX_HOST_RTL := rtl/al_pkg.sv rtl/rx/al_rx_pkg.sv dv/models/al_ram_macro_model.sv dv/models/fakeram7_256x32.sv \
	rtl/al_ram_sp.sv rtl/al_ahb_slave.sv rtl/al_irq_bank.sv rtl/rx/al_rx_regfile.sv rtl/rx/al_rx_records.sv \
	rtl/rx/al_rx_buf.sv rtl/rx/al_rx_host.sv rtl/rx/al_rx_ctrl.sv rtl/rx/al_rx_front.sv
RX_HOST_CPP := dv/rx_host/tb_rx_host.cpp dv/rx_host/rx_bench.cpp

# Package constants serve every unit, so the bench does not list the unused ones
$(RX_HOST_BIN): $(RX_HOST_RTL) $(RX_HOST_CHECKS) dv/rx_host/al_rx_host_tb.sv $(RX_HOST_CPP) \
		dv/rx_host/rx_bench.h dv/common/rx_names.h dv/ahb/ahb_bfm.h sw/al_uwb_rx_regs.h dv/cov/coverage_dump.h
	@mkdir -p $(RX_HOST_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/rx_host -I$(CURDIR)/sw" \
	  --top-module al_rx_host_tb --Mdir $(RX_HOST_DIR) -o Val_rx_host_tb \
	  $(RX_HOST_RTL) $(RX_HOST_CHECKS) dv/rx_host/al_rx_host_tb.sv $(RX_HOST_CPP)

.PHONY: test-rx-host
test-rx-host: $(RX_HOST_BIN)
	$(RX_HOST_BIN) $(RX_HOST_RUN_ARGS)

TESTS += test-rx-host
