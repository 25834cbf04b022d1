# Host port testbench

HOST_DIR := $(BUILD)/host
HOST_SRC := rtl/al_pkg.sv dv/models/al_ram_macro_model.sv dv/models/fakeram7_256x32.sv rtl/al_ram_sp.sv \
	rtl/al_ahb_slave.sv rtl/al_irq_bank.sv rtl/al_regfile.sv rtl/al_desc_queue.sv rtl/al_txbuf.sv \
	rtl/al_status_fifo.sv rtl/al_host_port.sv

# Package constants serve every unit, so the bench does not list the unused ones
$(HOST_DIR)/Vhost: $(HOST_SRC) dv/host/tb_host.cpp dv/host/host_model.h dv/common/tx_regs.h sw/al_uwb_tx_regs.h
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT) -I$(CURDIR)/dv/host -I$(CURDIR)/sw" \
		--top-module al_host_port --prefix Vhost --Mdir $(HOST_DIR) \
		$(HOST_SRC) dv/host/tb_host.cpp

.PHONY: test-host
test-host: $(HOST_DIR)/Vhost
	$< +verilator+rand+reset+2 +verilator+seed+7

TESTS += test-host
