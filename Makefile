# Akimiski-TMC build and check targets

SHELL := /bin/bash

TOP ?= akm_top
BUILD ?= build
JOBS ?= 4
SUITE ?=
TESTS ?=
RTL_F ?= rtl/akm.f
CHK_F ?= rtl/akm_chk.f
COVERAGE ?= 0
REPORT_ONLY ?= 0
BUILD_TIMEOUT ?= 1800
TEST_TIMEOUT ?= 1200
# Coverage instrumentation makes gcc much slower on the migration engine's
# testbench, whose instrumented build ran past 40 minutes on a loaded machine
COVERAGE_BUILD_TIMEOUT ?= 3600
# THREADS=2 builds the testbenches with Verilator --threads 2, into their own
# folder. The builds of a run compile on the cores that its test jobs leave,
# out of TEST_CORES (all cores unless set).
THREADS ?=
TEST_CORES ?=
# gcc optimization of the fast generated files of every testbench whose
# build.opts sets none, for make test and make mutants
FAST_OPT ?=
CORES := $(shell nproc)

export TOP BUILD RTL_F CHK_F TEST_CORES

.PHONY: lint test elab model mutants ci pnr synth gates

lint:
	scripts/lint.sh

# COVERAGE=1 builds and runs the same tests with coverage instrumentation into
# $(BUILD)/cov, with the same verdicts, for a later make coverage REPORT_ONLY=1
ifeq ($(COVERAGE),1)
test:
	@if [[ -n "$(THREADS)" ]]; then echo "test: THREADS is not supported with COVERAGE=1"; exit 1; fi
	python3 scripts/coverage.py --run-only --build-dir $(BUILD)/cov --jobs $(JOBS) \
	  --build-timeout $(COVERAGE_BUILD_TIMEOUT) --test-timeout $(TEST_TIMEOUT) \
	  --suite "$(SUITE)" --tests "$(TESTS)" --fast-opt="$(FAST_OPT)"
else
test:
	python3 scripts/run_tests.py --build-dir $(BUILD)/test$(if $(THREADS),_threads$(THREADS)) \
	  --jobs $(JOBS) $(if $(THREADS),--threads $(THREADS)) \
	  --build-timeout $(BUILD_TIMEOUT) --test-timeout $(TEST_TIMEOUT) \
	  --suite "$(SUITE)" --tests "$(TESTS)" --fast-opt="$(FAST_OPT)"
endif

elab:
	scripts/elab.sh

model:
	scripts/run_model.sh

# Layout of each unit at the reduced size, outside CI
# (PNR_TARGET=synth stops after synthesis and its timing estimate)
PNR_TARGET ?= finish
PNR_UNITS ?= akm_ctrl_pnr akm_ingress_pnr akm_ingress_regulator_pnr akm_lane_pnr \
  akm_host_agent_pnr akm_remap_pnr akm_hot_pnr akm_mig_pnr akm_frame_pnr \
  akm_req_xbar_pnr akm_bank_pnr akm_mem_ports_pnr
pnr:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  scripts/pnr.sh $$unit $(PNR_TARGET) || failed="$$failed $$unit"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "pnr: FAIL ($${failed# })"; exit 1; fi; \
	echo "pnr: PASS"

# Gate-level checks of each wrapper's synthesized netlist, outside CI
GATE_UNITS ?= akm_ingress_regulator_pnr
gates:
	@failed=""; \
	for unit in $(GATE_UNITS); do \
	  scripts/gates.sh $$unit || failed="$$failed $$unit"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "gates: FAIL ($${failed# })"; exit 1; fi; \
	echo "gates: PASS"

# Synthesis and timing of the full-size design, outside CI
SYNTH_TOP ?= akm_top
synth:
	PNR_SIZE=full scripts/pnr.sh $(SYNTH_TOP) synth

# Every parallel mutant run has its own builds, so each gets its share of the cores
mutants:
	TEST_CORES=$${TEST_CORES:-$$(( $(CORES) > $(JOBS) ? $(CORES) / $(JOBS) : 1 ))} \
	  python3 scripts/mutants.py run --jobs $(JOBS) --fast-opt="$(FAST_OPT)"

# SymbiYosys proofs at small sizes
.PHONY: formal
formal:
	scripts/formal.sh

.PHONY: coverage
ifeq ($(REPORT_ONLY),1)
coverage:
	python3 scripts/coverage.py --report-only --build-dir $(BUILD)/cov
else
coverage:
	python3 scripts/coverage.py --build-dir $(BUILD)/cov --jobs $(JOBS)
endif

# Every step runs even after a failure, so one CI log shows them all. The
# tests are built and run once, with coverage instrumentation, and the
# coverage step reports on the data of that run. Each step reports its wall
# time and the CPU time of everything it ran.
#
# The steps in CI_BACKGROUND start when the run starts and report at their
# own turn. Elaboration and the proofs run one single-threaded process at a
# time, so on a small machine either would leave a core idle for its whole
# run. Elaboration runs at nice 10, because it has no time limit that a slow
# start could break. The proofs keep the normal priority, because each task
# has a wall-clock limit.
CI_STEPS ?= lint test elab formal coverage mutants
CI_BACKGROUND ?= elab formal
CI_LOGS := $(BUILD)/ci
ci:
	@failed=""; \
	declare -A background; \
	settings_for() { \
	  case $$1 in \
	    test) echo "COVERAGE=1" ;; \
	    coverage) echo "REPORT_ONLY=1" ;; \
	  esac; \
	}; \
	niceness_for() { \
	  case $$1 in \
	    elab) echo 10 ;; \
	    *) echo 0 ;; \
	  esac; \
	}; \
	rm -rf $(CI_LOGS); mkdir -p $(CI_LOGS); \
	for target in $(CI_BACKGROUND); do \
	  [[ " $(CI_STEPS) " == *" $$target "* ]] || continue; \
	  settings=$$(settings_for $$target); \
	  echo "=== make $$target$${settings:+ $$settings} started in the background ($$(date -u +%H:%M:%S))"; \
	  ( TIMEFORMAT="=== make $$target took %0R s in the background, CPU %0U s user + %0S s system"; \
	    time nice -n $$(niceness_for $$target) $(MAKE) --no-print-directory $$target $$settings ) >$(CI_LOGS)/$$target.log 2>&1 & \
	  background[$$target]=$$!; \
	done; \
	for target in $(CI_STEPS); do \
	  settings=$$(settings_for $$target); \
	  if [[ -n "$${background[$$target]:-}" ]]; then \
	    echo "=== make $$target, waiting for its background run ($$(date -u +%H:%M:%S))"; \
	    wait $${background[$$target]} || failed="$$failed $$target"; \
	    cat $(CI_LOGS)/$$target.log; \
	    continue; \
	  fi; \
	  echo "=== make $$target$${settings:+ $$settings} ($$(date -u +%H:%M:%S))"; \
	  TIMEFORMAT="=== make $$target took %0R s, CPU %0U s user + %0S s system"; \
	  { time $(MAKE) --no-print-directory $$target $$settings; } 2>&1 || failed="$$failed $$target"; \
	done; \
	if [[ -n "$$failed" ]]; then echo "ci: FAIL ($${failed# })"; exit 1; fi; \
	echo "ci: PASS"
