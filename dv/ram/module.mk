# RAM wrapper tests

RAM_DIR := $(BUILD)/ram
RAM_RTL := $(shell cat dv/models/models.f) rtl/al_ram_sp.sv
RAM_BENCH := dv/ram/al_ram_sp_check.sv dv/ram/al_ram_tb.sv

# Legal accesses against a model of each memory, then one run for each illegal access and one for the
# shapes without a macro, each of which must fail
.PHONY: test-ram
test-ram:
	PYTHONDONTWRITEBYTECODE=1 $(PYTHON) dv/ram/run_ram.py --sim "$(SIM_SV)" --work $(RAM_DIR) \
	  --rtl $(RAM_RTL) --bench $(RAM_BENCH) --shapes dv/ram/al_ram_shape_tb.sv

TESTS += test-ram
