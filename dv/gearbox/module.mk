# Gearbox and preamble generator tests

GEARBOX_BUILD := $(BUILD)/gearbox
GEARBOX_RTL := rtl/al_pkg.sv rtl/al_gearbox.sv
GEARBOX_CHECK := dv/formal/gearbox/al_gearbox_check.sv dv/formal/gearbox/al_gearbox_watch.sv \
	dv/formal/gearbox/al_gearbox_bind.sv
PREAMBLE_RTL := rtl/al_pkg.sv rtl/al_preamble_gen.sv
GEARBOX_SIM_FLAGS := --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	--x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)"
GEARBOX_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+7

.PHONY: test-gearbox test-preamble formal-gearbox

# The proof's checks are bound into the gearbox, so the bench runs every proved property
$(GEARBOX_BUILD)/gearbox/Val_gearbox: $(GEARBOX_RTL) $(GEARBOX_CHECK) dv/gearbox/tb_gearbox.cpp
	$(SIM_VERILATE) $(GEARBOX_SIM_FLAGS) --top-module al_gearbox --Mdir $(GEARBOX_BUILD)/gearbox \
		$(GEARBOX_RTL) $(GEARBOX_CHECK) dv/gearbox/tb_gearbox.cpp

$(GEARBOX_BUILD)/preamble/Val_preamble_gen: $(PREAMBLE_RTL) dv/gearbox/tb_preamble.cpp dv/model/al_model.cpp dv/model/al_model.h
	$(SIM_VERILATE) $(GEARBOX_SIM_FLAGS) -CFLAGS -I$(CURDIR)/dv/model --top-module al_preamble_gen \
		--Mdir $(GEARBOX_BUILD)/preamble $(PREAMBLE_RTL) dv/gearbox/tb_preamble.cpp $(CURDIR)/dv/model/al_model.cpp

test-gearbox: $(GEARBOX_BUILD)/gearbox/Val_gearbox
	$< $(GEARBOX_RUN_FLAGS)

test-preamble: $(GEARBOX_BUILD)/preamble/Val_preamble_gen
	$< $(GEARBOX_RUN_FLAGS)

# Gearbox proof: unbounded proof, bounded cross-check and cover points, one target a task so the
# runner can take them in parallel
GEARBOX_TASKS := prove bmc cover

.PHONY: $(addprefix formal-gearbox-,$(GEARBOX_TASKS))
formal-gearbox: $(addprefix formal-gearbox-,$(GEARBOX_TASKS))

$(addprefix formal-gearbox-,$(GEARBOX_TASKS)): formal-gearbox-%:
	dv/formal/gearbox/run.sh $* $(GEARBOX_BUILD)/formal

TESTS += test-gearbox test-preamble
FORMAL += $(addprefix formal-gearbox-,$(GEARBOX_TASKS))
