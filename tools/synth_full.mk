# ============================================================================
# synth_full.mk : whole-design synthesis for ASAP7 (make synth)
# ============================================================================

SYNTH_DIR      := $(BUILD)/synth
SYNTH_LIB_DIR  ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_CELLS    := AO INVBUF OA SIMPLE
SYNTH_MACROS   := 256x256 2048x39 256x32 256x34 128x64 64x256 64x21 64x25 64x28
SYNTH_REGFILES := 128x64 64x64 32x46
SYNTH_LIBS     := $(foreach kind,$(SYNTH_CELLS),$(wildcard $(SYNTH_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_SS_nldm_2*.lib.gz)) \
                  $(SYNTH_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(foreach macro,$(SYNTH_MACROS),$(SYNTH_LIB_DIR)/fakeram7_$(macro).lib) \
                  $(foreach macro,$(SYNTH_REGFILES),$(SYNTH_LIB_DIR)/fakeregfile_$(macro).lib)
SYNTH_THREADS  ?= 4
SHELL          := /bin/bash

.PHONY: synth synth-default synth-reduced synth-unit

synth: synth-default synth-reduced

synth-default synth-reduced: synth-%:
	@mkdir -p $(SYNTH_DIR)/$*
	@test -n "$(FLOW_HOME)" || { echo "FAIL   synth $*: FLOW_HOME is not set"; exit 1; }
	@LQ_SYNTH_LIBS="$(SYNTH_LIBS)" LQ_SYNTH_THREADS=$(SYNTH_THREADS) \
	  gatesyn --run-record $(SYNTH_DIR)/$*/record.json tools/synth.tcl rtl/lq_rtl.f syn/lq_top.sdc \
	  $(SYNTH_DIR)/$* $(if $(filter reduced,$*),LQ_HAS_PSFP=0 LQ_HAS_CBS=0,LQ_HAS_PSFP=1 LQ_HAS_CBS=1) \
	  > $(SYNTH_DIR)/$*/synth.log 2>&1 \
	  || { echo "FAIL   synth $*: see $(SYNTH_DIR)/$*/synth.log"; exit 1; }
	@python3 tools/synth_summary.py $(SYNTH_DIR)/$* | tee $(SYNTH_DIR)/$*/summary.txt; \
	  exit $${PIPESTATUS[0]}

# One unit on its own, from the same script and SDC: make synth-unit
# UNIT=lq_tsel UNIT_PARAMS="LQ_HAS_CBS=1". Only paths between the unit's own
# registers are timed, because the SDC names the ports of lq_top. UNIT_TAG
# keeps runs of one unit with other parameters apart.
UNIT          ?= lq_tsel
UNIT_PARAMS   ?=
UNIT_TAG      ?= $(UNIT)
UNIT_DIR      := $(SYNTH_DIR)/unit-$(UNIT_TAG)

synth-unit:
	@mkdir -p $(UNIT_DIR)
	@test -n "$(FLOW_HOME)" || { echo "FAIL   synth $(UNIT): FLOW_HOME is not set"; exit 1; }
	@LQ_SYNTH_LIBS="$(SYNTH_LIBS)" LQ_SYNTH_THREADS=$(SYNTH_THREADS) LQ_SYNTH_TOP=$(UNIT) \
	  gatesyn --run-record $(UNIT_DIR)/record.json tools/synth.tcl rtl/lq_rtl.f syn/lq_top.sdc \
	  $(UNIT_DIR) $(UNIT_PARAMS) > $(UNIT_DIR)/synth.log 2>&1 \
	  || { echo "FAIL   synth $(UNIT): see $(UNIT_DIR)/synth.log"; exit 1; }
	@python3 tools/synth_summary.py $(UNIT_DIR) | tee $(UNIT_DIR)/summary.txt; \
	  exit $${PIPESTATUS[0]}
