# Frame control unit test

FCTRL_DIR := $(BUILD)/fctrl
FCTRL_SRC := rtl/al_pkg.sv rtl/al_frame_ctrl.sv dv/fctrl/tb_fctrl.sv
FCTRL_RUN_ARGS := +verilator+rand+reset+2 +verilator+seed+7

# Package constants serve every unit, so the bench does not list the unused ones
$(FCTRL_DIR)/Vtb_fctrl: $(FCTRL_SRC) dv/fctrl/tb_fctrl.cpp
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal -Wno-UNUSEDPARAM \
		--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)" \
		--top-module tb_fctrl --Mdir $(FCTRL_DIR) -o Vtb_fctrl \
		$(FCTRL_SRC) dv/fctrl/tb_fctrl.cpp

.PHONY: test-fctrl
test-fctrl: $(FCTRL_DIR)/Vtb_fctrl
	$< $(FCTRL_RUN_ARGS)

TESTS += test-fctrl
