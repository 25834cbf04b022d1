# Python cross-checks of the reference model

PY := $(PYTHON)
PY_ENV := MODEL_CLI=$(MODEL_CLI) COEF_TABLE=$(COEF_TABLE) PYTHONDONTWRITEBYTECODE=1
PY_BUILD := $(BUILD)/py
SQNR_DUMP := $(BUILD)/tb/sqnr_frame.txt

.PHONY: test-py sqnr

# Run every check script, then fail if any one failed
test-py: $(MODEL_CLI)
	@mkdir -p $(PY_BUILD)
	@good=0; bad=0; \
	for check in check_coding check_spectra check_sqnr check_sts check_slot; do \
	  echo "== $$check"; \
	  if $(PY_ENV) PY_BUILD=$(PY_BUILD) $(PY) dv/py/$$check.py; then good=$$((good + 1)); else bad=$$((bad + 1)); fi; \
	done; \
	echo "python checks: $$good passed, $$bad failed"; \
	test $$bad -eq 0

# Measure the dump that the top-level test writes; test-top removes the old one first
sqnr: $(MODEL_CLI)
	$(PY_ENV) $(PY) dv/py/sqnr.py $(SQNR_DUMP)

TESTS += test-py
