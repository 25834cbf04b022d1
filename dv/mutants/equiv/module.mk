# Mutant equivalence proofs

EQUIV_BUILD := $(abspath $(BUILD))/eqy
EQUIV_JOBS ?= $(JOBS)

.PHONY: equiv equiv-M14 equiv-M15 equiv-M18 equiv-M38 equiv-M41 equiv-M75 equiv-M83 equiv-M84 equiv-M104

equiv-M14:
	dv/mutants/equiv/M14/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M15:
	dv/mutants/equiv/M15/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M18:
	dv/mutants/equiv/M18/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M38:
	dv/mutants/equiv/M38/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M41:
	dv/mutants/equiv/M41/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M75:
	dv/mutants/equiv/M75/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M83:
	dv/mutants/equiv/M83/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M84:
	dv/mutants/equiv/M84/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv-M104:
	dv/mutants/equiv/M104/run.sh --build $(EQUIV_BUILD) --jobs $(EQUIV_JOBS)

equiv: equiv-M14 equiv-M15 equiv-M18 equiv-M38 equiv-M41 equiv-M75 equiv-M83 equiv-M84 equiv-M104
