# ============================================================================
# formal.mk : proofs of formal/proofs.list
# ============================================================================

FORMAL_JOBS ?= 2

.PHONY: formal

formal:
	@python3 formal/run_formal.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS)
