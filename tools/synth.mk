# ============================================================================
# synth.mk : synthesis lint (elab) of each shipped build
# ============================================================================

ELAB_FILELIST ?= rtl/lq_rtl.f
ELAB_TOP      ?= lq_top
ELAB_DIR      := $(BUILD)/elab

.PHONY: elab elab-default elab-reduced

elab: elab-default elab-reduced

elab-default:
	@tools/elab_check.py $(ELAB_TOP) $(ELAB_FILELIST) default $(ELAB_DIR) LQ_HAS_PSFP=1 LQ_HAS_CBS=1

elab-reduced:
	@tools/elab_check.py $(ELAB_TOP) $(ELAB_FILELIST) reduced $(ELAB_DIR) LQ_HAS_PSFP=0 LQ_HAS_CBS=0
