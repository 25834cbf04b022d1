# Timebase, scheduler and AFE sequencer bench, and the late-rule proof

SCHED_BUILD := $(BUILD)/sched/sim
SCHED_RTL := rtl/al_pkg.sv rtl/al_timebase.sv rtl/al_scheduler.sv rtl/al_afe_seq.sv
SCHED_BIN := $(SCHED_BUILD)/Val_sched_tb

$(SCHED_BIN): $(SCHED_RTL) dv/sched/al_sched_tb.sv dv/sched/sched_tb.cpp
	$(SIM_VERILATE) --cc --exe --build -j $(JOBS) --assert -Wall -Wno-fatal \
	  --x-initial unique --x-assign unique -CFLAGS "$(CXXOPT)" \
	  --top-module al_sched_tb --Mdir $(SCHED_BUILD) -o Val_sched_tb \
	  $(SCHED_RTL) dv/sched/al_sched_tb.sv dv/sched/sched_tb.cpp

.PHONY: test-sched formal-late
test-sched: $(SCHED_BIN)
	$(SCHED_BIN) +verilator+rand+reset+2 +verilator+seed+7

# Unbounded proofs of the late rule at two scaled sizes, then the cover points
SCHED_FORMAL := $(abspath $(BUILD))/sched/formal

# Each task is a target of its own, so the runner can take them in parallel
LATE_TASKS := small lead cover cover_response

.PHONY: $(addprefix formal-late-,$(LATE_TASKS))
formal-late: $(addprefix formal-late-,$(LATE_TASKS))

$(addprefix formal-late-,$(LATE_TASKS)): formal-late-%:
	rm -rf $(SCHED_FORMAL)/$*
	mkdir -p $(SCHED_FORMAL)
	@echo "late rule: task $*"
	@if (cd dv/formal/late_rule && sby -f -d $(SCHED_FORMAL)/$* late_rule.sby $*) && \
	    python3 dv/formal/check_properties.py $(SCHED_FORMAL)/$*; then \
	  echo "late rule $*: 1 passed, 0 failed"; \
	else \
	  echo "late rule $*: 0 passed, 1 failed"; exit 1; \
	fi

TESTS += test-sched
FORMAL += $(addprefix formal-late-,$(LATE_TASKS))
