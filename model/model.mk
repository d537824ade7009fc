# ============================================================================
# model.mk : Murphi model checks of the buffer protocol
# ============================================================================

MODEL_DIR     ?= model
MODEL_BUILD   ?= build/model
MODEL_NAMES   ?= lq_buf_msg lq_buf_pipe
MODEL_THREADS ?= 2
MODEL_LIMIT   ?= 300

RUMUR         ?= rumur
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -O2 -mcx16

.PHONY: model model-clean
.SECONDARY:

model: $(MODEL_NAMES:%=$(MODEL_BUILD)/%.pass)

$(MODEL_BUILD)/%.c: $(MODEL_DIR)/%.m
	@mkdir -p $(MODEL_BUILD)
	$(RUMUR) --threads $(MODEL_THREADS) --pack-state off --output $@ $<

$(MODEL_BUILD)/%.verifier: $(MODEL_BUILD)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# A run fails on any reported error and on reaching the time limit
$(MODEL_BUILD)/%.pass: $(MODEL_BUILD)/%.verifier
	@rm -f $@
	@start=$$(date +%s); \
	timeout $(MODEL_LIMIT) $(abspath $<) > $(MODEL_BUILD)/$*.log 2>&1; rc=$$?; \
	end=$$(date +%s); \
	if [ $$rc -eq 124 ]; then \
	  echo "$*: no result within $(MODEL_LIMIT) s"; exit 1; \
	fi; \
	if [ $$rc -ne 0 ] || ! grep -q 'No error found' $(MODEL_BUILD)/$*.log; then \
	  grep -A2 'error trace for' $(MODEL_BUILD)/$*.log; \
	  echo "$*: FAIL, see $(MODEL_BUILD)/$*.log"; exit 1; \
	fi; \
	states=$$(grep -o '[0-9]* states, [0-9]* rules fired' $(MODEL_BUILD)/$*.log); \
	echo "$*: pass, $$states, $$((end - start)) s" | tee $@

model-clean:
	rm -rf $(MODEL_BUILD)
