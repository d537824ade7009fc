# ============================================================================
# lint.mk : Verilator and slang lint of each shipped build
# ============================================================================

LINT_FILELIST  ?= rtl/lq_rtl.f
LINT_TOP       ?= lq_top
LINT_WAIVERS   ?= rtl/lint_waivers.vlt
LINT_DIR       := $(BUILD)/lint
# Build name and top-level parameters of each shipped build
LINT_BUILDS    := default:LQ_HAS_PSFP=1,LQ_HAS_CBS=1 reduced:LQ_HAS_PSFP=0,LQ_HAS_CBS=0
# Common wrappers linted on their own, with the macro branch of the RAM too
LINT_UNITS     := lq_sync_bit lq_rst_sync lq_cdc_guard lq_sync_toggle lq_async_fifo lq_ram_1p \
                  lq_ram_1r1w

.PHONY: lint lint-top lint-units

lint: lint-units lint-top

lint-top:
	@mkdir -p $(LINT_DIR)
	@tools/lint_top.sh $(LINT_TOP) $(LINT_FILELIST) $(LINT_WAIVERS) $(LINT_DIR) $(LINT_BUILDS)

lint-units:
	@mkdir -p $(LINT_DIR)
	@tools/lint_units.sh $(LINT_FILELIST) $(LINT_WAIVERS) $(LINT_DIR) $(LINT_UNITS)
