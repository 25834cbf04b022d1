# Alloa-UWB build and test

TOP := al_uwb_tx
RTL_F := rtl/al_uwb_tx.f
MODELS_F := dv/models/models.f
BUILD := build
JOBS ?= $(shell nproc)
CXXOPT := -O2
PYTHON ?= python3

include tools/tools.mk

# Test, proof and mutant targets, added by each area's module.mk
TESTS :=
FORMAL :=
include $(sort $(wildcard dv/formal/*/module.mk))
include $(sort $(wildcard dv/*/module.mk))
include dv/mutants/equiv/module.mk

.PHONY: all ci lint lint-verilator lint-slang test elab formal mutants coverage synth pnr clean
.PHONY: pnr-tx pnr-block pnr-gate pnr-layout pnr-equiv
all: lint elab test

# Shared job slots: a runner that sees them starts every target at once, and each
# case waits for one of JOBS slots, so the stages share the machine. The directed
# cases that take minutes, on their own and under coverage, start first.
LONG_CASES := long_payloads sts_modes sts_long_preamble repeat_stop_sweep preamble_lengths lanes_phases \
	slot_from_beacon slot_across_wrap
SLOTS := AL_SLOTS=$(CURDIR)/$(BUILD)/slots AL_SLOT_COUNT=$(JOBS) AL_LONG_CASES="$(LONG_CASES)"

# Targets that run their cases in slots of their own, so the runner holds none for them
FANOUT := coverage mutants test-top test-top-random test-rx-top test-sys

# Everything CI runs, in one run of the test runner
CI_TARGETS := coverage test-top-random mutants test-rx-top test-top test-sys $(FORMAL) \
	$(filter-out test-top test-top-random test-rx-top test-sys,$(TESTS)) ci-lint ci-elab ci-budgets sqnr

ci: model-lib rx-channel
	-$(MAKE) --no-print-directory ci-builds
	$(SLOTS) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs \
		--fanout "$(FANOUT)" --after sqnr:test-top $(CI_TARGETS)

# Build the benches of the fanned-out targets first, on every core, the coverage builds
# among them. A failed build is left to fail its targets in the run.
.PHONY: ci-builds
ci-builds: tb-build rx-top-build $(SYS_BIN)
	$(MAKE) --no-print-directory BUILD=$(COV_DIR) SIM_VERILATE="$(COV_VERILATE)" \
		tb-build rx-top-build $(COV_DIR)/sys/$(notdir $(SYS_BIN))

# Stages without a summary line of their own, judged by their exit status
.PHONY: ci-lint ci-elab ci-budgets
ci-lint ci-elab ci-budgets: ci-%:
	@if $(MAKE) --no-print-directory $*; then echo "$*: 1 passed, 0 failed"; else echo "$*: 0 passed, 1 failed"; exit 1; fi

# Lint both shipped builds with both tools
lint: lint-verilator lint-slang lint-rx

lint-verilator:
	@echo "lint: verilator -Wall over $(RTL_F)"
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) -f $(MODELS_F) dv/lint/waivers.vlt

lint-slang:
	@echo "lint: slang over $(RTL_F)"
	slang --top $(TOP) -f $(RTL_F) -f $(MODELS_F) --error-limit 50

# Run every test target and summarise, known failures listed in dv/known_failures.txt
test: model-lib rx-channel
	$(SLOTS) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs \
		--fanout "$(FANOUT)" $(TESTS)

# Read both designs as synthesis does
elab: elab-rx
	@echo "elab: design read with latch, loop and driver checks"
	$(call ELAB_CHECK,$(TOP),$(RTL_F),syn/macros.v)

formal: model-lib
	$(SLOTS) $(PYTHON) dv/run_tests.py --jobs $(JOBS) --known dv/known_failures.txt --log-dir $(BUILD)/logs $(FORMAL)

# Rows to run instead of those enabled for CI, comma-separated ids
MUTANT_ROWS ?=

mutants:
	$(SLOTS) $(PYTHON) dv/mutants/run_mutants.py --jobs $(JOBS) --table dv/mutants/mutants.tsv --build $(BUILD) \
		$(if $(MUTANT_ROWS),--only $(MUTANT_ROWS))

# Synthesis at the slow corner
synth:
	$(SYNTH_RUN)

# Hold budgets of the nets between the blocks
.PHONY: budgets
budgets:
	$(PYTHON) syn/check_budgets.py

# Sign-off of both blocks, outside CI
pnr: pnr-tx pnr-rx

# Transmitter's layout configuration and gate-level tests
LAYOUT_CONFIG := syn/config.mk
GATE_RESET_TB := dv/gate/tb_gate_reset.sv
GATE_TOP_SRC = $(TB_SRC)
GATE_TOP_INCLUDES := dv/model dv/tb
GATE_TOP_ARGS = --coef $(COEF_TABLE) --build $(GATE_DIR)/top --test immediate

pnr-tx: pnr-block

# Synthesis, gate-level checks, layout and equivalence of the block named by TOP
pnr-block: synth $(MODEL_LIB)
	$(GATE_RESET_RUN)
	$(GATE_TOP_RUN)
	$(LAYOUT_RUN)
	$(EQUIV_RUN)

# Single steps on the block's existing netlist
pnr-gate: $(MODEL_LIB)
	$(GATE_RESET_RUN)
	$(GATE_TOP_RUN)

pnr-layout:
	$(LAYOUT_RUN)

pnr-equiv:
	$(EQUIV_RUN)

clean:
	rm -rf $(BUILD)
