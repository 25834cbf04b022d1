# Slot sequence and slot timer tests

SLOT_DIR := $(BUILD)/slot
SLOT_SRC := rtl/al_pkg.sv rtl/al_slot_seq.sv rtl/al_slot_timer.sv dv/slot/al_slot_tb.sv
SLOT_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+5

# Package constants serve every unit, so the bench does not list the unused ones
$(SLOT_DIR)/Val_slot_tb: $(SLOT_SRC) dv/slot/tb_slot.cpp
	@mkdir -p $(SLOT_DIR)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)" \
		--top-module al_slot_tb --Mdir $(SLOT_DIR) -o Val_slot_tb \
		$(SLOT_SRC) dv/slot/tb_slot.cpp

.PHONY: test-slot
test-slot: $(SLOT_DIR)/Val_slot_tb
	$< $(SLOT_RUN_ARGS)

TESTS += test-slot
