# Alloa-UWB build and test

TOP := al_uwb_tx
RTL_F := rtl/al_uwb_tx.f
BUILD := build
JOBS ?= $(shell nproc)
CXXOPT := -O2

include tools/tools.mk

# Test targets, added by each area's module.mk
TESTS :=
include $(sort $(wildcard dv/*/module.mk))

.PHONY: all lint test elab clean
all: lint elab test

# Lint both tools over the shipped file list
lint:
	verilator --lint-only -Wall --top-module $(TOP) -f $(RTL_F) dv/lint/waivers.vlt
	slang --top $(TOP) -f $(RTL_F) -Weverything -Wno-unused-but-set-variable

test: $(TESTS)

elab:
	$(call ELAB_CHECK,$(TOP),$(RTL_F))

clean:
	rm -rf $(BUILD)
