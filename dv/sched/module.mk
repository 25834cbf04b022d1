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

# Bounded proofs of the late rule without and with slot frames, then the cover points
SCHED_FORMAL := $(abspath $(BUILD))/sched/formal

formal-late:
	rm -rf $(SCHED_FORMAL)
	mkdir -p $(SCHED_FORMAL)
	@pass=0; fail=0; \
	for task in bmc slot cover; do \
	  echo "late rule: task $$task"; \
	  if (cd dv/formal/late_rule && sby -f -d $(SCHED_FORMAL)/$$task late_rule.sby $$task); then \
	    pass=$$((pass + 1)); else fail=$$((fail + 1)); fi; \
	done; \
	echo "late rule: $$pass passed, $$fail failed"; \
	test $$fail -eq 0

TESTS += test-sched
FORMAL += formal-late
