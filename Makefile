# Akimiski-TMC build and check targets

SHELL := /bin/bash

TOP ?= akm_top
BUILD ?= build
JOBS ?= 4
SUITE ?=
TESTS ?=
RTL_F ?= rtl/akm.f
CHK_F ?= rtl/akm_chk.f

export TOP BUILD RTL_F CHK_F

.PHONY: lint test elab model mutants ci pnr

lint:
	scripts/lint.sh

test:
	python3 scripts/run_tests.py --build-dir $(BUILD)/test --jobs $(JOBS) \
	  --suite "$(SUITE)" --tests "$(TESTS)"

elab:
	scripts/elab.sh

model:
	scripts/run_model.sh

# Layout of each unit at the reduced size, outside CI
PNR_UNITS ?= akm_rr_arb
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  scripts/pnr.sh $$unit || failed="$$failed $$unit"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "pnr: FAIL ($${failed# })"; exit 1; fi

mutants:
	python3 scripts/mutants.py run --jobs $(JOBS)

# Every step runs even after a failure, so one CI log shows them all
ci:
	@failed=""; \
	for target in lint test elab mutants; do \
	  echo "=== make $$target"; \
	  $(MAKE) --no-print-directory $$target || failed="$$failed $$target"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "ci: FAIL ($${failed# })"; exit 1; fi; \
	echo "ci: PASS"
