# ============================================================================
# Makefile : lint, test and elaboration of the switch
# ============================================================================
# The tool commands are in tools/*.mk.

BUILD ?= build

.PHONY: all lint test test-long elab model coverage formal mutants clean

all: lint test elab

include tools/lint.mk
include tools/sim.mk
include tools/synth.mk
include tools/synth_full.mk
include tools/pnr.mk

# Protocol models, defined in model/model.mk
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing" >&2
	@exit 1
endif

# One-line RTL faults of dv/mutants/mutants.tsv, each run against its test
mutants:
	@python3 dv/mutants/run_mutants.py --build $(BUILD)/mutants --jobs $(TEST_JOBS)

# Proofs, defined in formal/formal.mk
include formal/formal.mk

# ----------------------------------------------------------------------------
# Coverage
# ----------------------------------------------------------------------------
# Line and branch coverage of rtl/, merged from the Verilator tests of the
# last make test, whose models are all built with coverage. The cover points
# of the test plan are counted over every test of that run. With test among
# the goals, the report waits for it.
COVERAGE_DIR     := $(BUILD)/coverage
COVERAGE_TARGET  ?= 90
COVERAGE_TIMEOUT ?= 1200

coverage: $(filter test,$(MAKECMDGOALS))
	@if [ ! -s $(BUILD)/results.tsv ]; then \
	  echo "FAIL   coverage  no results of make test in $(BUILD)/results.tsv"; \
	  echo "FAIL   cover_points  no results of make test in $(BUILD)/results.tsv"; exit 1; fi
	@timeout $(COVERAGE_TIMEOUT) python3 dv/coverage/report.py --results $(BUILD)/results.tsv \
	  --tests $(BUILD)/tests --exclusions dv/coverage/exclusions.list \
	  --sources rtl/lq_rtl.f --out $(COVERAGE_DIR)/report \
	  --target $(COVERAGE_TARGET) --plan doc/test_plan.rst --list $(TEST_LIST); code=$$?; \
	if [ $$code -eq 124 ]; then echo "FAIL   coverage  report not done in $(COVERAGE_TIMEOUT) s"; fi; \
	exit $$code

clean:
	rm -rf $(BUILD)
