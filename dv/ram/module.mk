# RAM wrapper tests

RAM_DIR := $(BUILD)/ram
RAM_SRC := $(shell cat dv/models/models.f) rtl/al_ram_sp.sv dv/ram/al_ram_sp_check.sv dv/ram/al_ram_tb.sv

# Legal accesses against a model of each memory, then one run for each illegal access, which must fail
.PHONY: test-ram
test-ram:
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/ram/run_ram.py --sim "$(SIM_SV)" --work $(RAM_DIR) $(RAM_SRC)

TESTS += test-ram
