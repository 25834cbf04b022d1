# AES and STS generator tests

STS_BUILD := $(BUILD)/sts
STS_RTL := rtl/al_pkg.sv rtl/al_aes128.sv rtl/al_sts_gen.sv
STS_BIN := $(STS_BUILD)/Val_sts_tb
STS_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+13

# Both units under one bench top, each with its own reset
$(STS_BIN): $(STS_RTL) dv/sts/al_sts_tb.sv dv/sts/tb_sts.cpp dv/cov/coverage_dump.h dv/lint/waivers.vlt
	@mkdir -p $(STS_BUILD)
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)" \
	  --top-module al_sts_tb --Mdir $(STS_BUILD) -o Val_sts_tb \
	  dv/lint/waivers.vlt $(STS_RTL) dv/sts/al_sts_tb.sv dv/sts/tb_sts.cpp

.PHONY: test-sts
test-sts: $(STS_BIN)
	$(STS_BIN) $(STS_RUN_ARGS)

TESTS += test-sts
