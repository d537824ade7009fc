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

# Declared, not yet built
coverage:
	@echo "$@: not yet available" >&2
	@exit 1

clean:
	rm -rf $(BUILD)
