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
# Line and branch coverage of rtl/ on Verilator, whose models are built with
# coverage under $(BUILD)/coverage. The report runs after failed tests too,
# and either failure fails the target. Cover points of the test plan are
# counted over these runs and the last make test.
COVERAGE_DIR    := $(BUILD)/coverage
COVERAGE_JOBS   ?= 4
COVERAGE_TARGET ?= 90
COVERAGE_LIST   ?= dv/coverage/tests.list

coverage:
	+@rm -f $(COVERAGE_DIR)/results.tsv; \
	LQ_COVERAGE=dv/coverage/rtl_only.vlt python3 dv/run_tests.py \
	  --list $(TEST_LIST) $(TEST_LONG_LIST) --select $(COVERAGE_LIST) \
	  --simulator verilator --known dv/known_fail.list --runner tools/run_test.sh \
	  --build $(COVERAGE_DIR) --jobs $(COVERAGE_JOBS) --timeout $(TEST_TIMEOUT) \
	  --results $(COVERAGE_DIR)/results.tsv; tests=$$?; \
	python3 dv/coverage/report.py --results $(COVERAGE_DIR)/results.tsv \
	  --tests $(COVERAGE_DIR)/tests --exclusions dv/coverage/exclusions.list \
	  --sources rtl/lq_rtl.f --out $(COVERAGE_DIR)/report \
	  --target $(COVERAGE_TARGET) --plan doc/test_plan.rst \
	  --cover-results $(BUILD)/results.tsv; report=$$?; \
	[ $$tests -eq 0 ] && [ $$report -eq 0 ]


clean:
	rm -rf $(BUILD)
