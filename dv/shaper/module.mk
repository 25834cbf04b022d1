# Pulse shaper and coefficient table tests

SHAPER_BUILD := $(BUILD)/shaper
SHAPER_RTL := rtl/al_pkg.sv rtl/al_coef_rom.sv rtl/al_pulse_shaper.sv
SHAPER_TABLE := dv/tests/cases/coef_rom.txt
SHAPER_SIM_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)"
SHAPER_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+11 +coef_table=$(SHAPER_TABLE)

.PHONY: test-shaper test-pulses coef-rom

$(SHAPER_BUILD)/tb/Val_pulse_shaper: $(SHAPER_RTL) dv/shaper/tb_shaper.cpp
	$(SIM_VERILATE) $(SHAPER_SIM_FLAGS) --top-module al_pulse_shaper --Mdir $(SHAPER_BUILD)/tb \
		$(SHAPER_RTL) dv/shaper/tb_shaper.cpp

test-shaper: $(SHAPER_BUILD)/tb/Val_pulse_shaper
	$< $(SHAPER_RUN_FLAGS)

test-pulses:
	python3 dv/shaper/check_pulses.py --table $(SHAPER_TABLE)

# Regenerate the table files from the pulse definitions
coef-rom:
	python3 rtl/gen/gen_coef_rom.py

TESTS += test-shaper test-pulses
