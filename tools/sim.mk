# ============================================================================
# sim.mk : test runs on Verilator and the project simulator (Poppy)
# ============================================================================

TEST_LIST    ?= dv/tests.list
TEST_JOBS    ?= $(shell n=$$(nproc); [ $$n -gt 6 ] && n=6; echo $$n)
TEST_TIMEOUT ?= 2400
TESTS        ?=

.PHONY: test

test:
	@LQ_BUILD=$(BUILD) python3 dv/run_tests.py --list $(TEST_LIST) --known dv/known_fail.list \
	  --runner tools/run_test.sh --build $(BUILD) --jobs $(TEST_JOBS) \
	  --timeout $(TEST_TIMEOUT) $(TESTS)
