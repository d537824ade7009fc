# ============================================================================
# pnr.mk : unit synthesis, layout and equivalence (make pnr)
# ============================================================================

include syn/units.mk

PNR_DIR        := $(BUILD)/pnr
PNR_UNITS      ?= $(LQ_PNR_UNITS)
PNR_CORES      ?= 4
PNR_JOBS       ?= 2
PNR_EQ_WALL    ?= 1800
PNR_ROUTER     ?= $(shell command -v laypnr)
PNR_KEEP_REGS  ?= lq_mac_1g lq_mac_10g
PNR_LIB_DIR    := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_LIBS       := $(foreach kind,AO INVBUF OA SIMPLE,$(wildcard $(PNR_LIB_DIR)/asap7sc7p5t_$(kind)_RVT_SS_nldm_2*.lib.gz)) \
                  $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(wildcard $(PNR_LIB_DIR)/fakeram7_*.lib $(PNR_LIB_DIR)/fakeregfile_*.lib)
SHELL          := /bin/bash

.PHONY: pnr pnr-table $(addprefix pnr-,$(LQ_PNR_UNITS)) \
        $(addprefix pnr-synth-,$(LQ_PNR_UNITS)) $(addprefix pnr-flow-,$(LQ_PNR_UNITS)) \
        $(addprefix pnr-eq-,$(LQ_PNR_UNITS))

# Every unit is tried, PNR_JOBS at a time, and the table fails on any unit
# that did not end.
pnr:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-,$(PNR_UNITS)) || status=1; \
	$(MAKE) --no-print-directory pnr-table || status=1; exit $$status

pnr-table:
	@python3 syn/pnr_table.py --dir $(PNR_DIR) $(PNR_UNITS)

$(addprefix pnr-,$(LQ_PNR_UNITS)): pnr-%:
	@$(MAKE) --no-print-directory pnr-synth-$*
	@$(MAKE) --no-print-directory pnr-flow-$*
	@$(MAKE) --no-print-directory pnr-eq-$*

# ----------------------------------------------------------------------------
# Synthesis of one unit
# ----------------------------------------------------------------------------
$(addprefix pnr-synth-,$(LQ_PNR_UNITS)): pnr-synth-%:
	@test -n "$(FLOW_HOME)" || { echo "FAIL   pnr $*: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/synth && mkdir -p $(PNR_DIR)/$*/synth
	@start=$$(date +%s); \
	  LQ_SYNTH_LIBS="$(PNR_LIBS)" LQ_SYNTH_THREADS=$(PNR_CORES) LQ_PHY_PERIOD=$(call lq_unit_phy,$*) \
	  LQ_KEEP_REGISTERS=$(if $(filter $*,$(PNR_KEEP_REGS)),1,0) \
	  gatesyn --run-record $(PNR_DIR)/$*/synth/record.json tools/pnr_synth.tcl rtl/lq_rtl.f \
	  syn/lq_unit.sdc $(PNR_DIR)/$*/synth $(call lq_unit_top,$*) $(call lq_unit_params,$*) \
	  > $(PNR_DIR)/$*/synth/synth.log 2>&1 \
	  || { echo "FAIL   pnr $*: synthesis, see $(PNR_DIR)/$*/synth/synth.log"; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > $(PNR_DIR)/$*/synth/seconds
	@grep -h "FLOW-040" $(PNR_DIR)/$*/synth/synth.log | sed "s/^/$*: /"

# ----------------------------------------------------------------------------
# Layout of one unit
# ----------------------------------------------------------------------------
# The stock flow runs in the unit's folder, on laypnr, from the netlist
# above. LQ_STAGE_<unit> of syn/units.mk stops a large unit early. The flow
# gets no flags of the make above it: its stages write some files beside
# their targets, so it must run one step at a time and stop at the first
# error, whatever -j and -k make pnr itself runs with.
$(addprefix pnr-flow-,$(LQ_PNR_UNITS)): pnr-flow-%:
	@test -x "$(PNR_ROUTER)" || { echo "FAIL   pnr $*: laypnr not found"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/flow && mkdir -p $(PNR_DIR)/$*/flow
	@start=$$(date +%s); cd $(PNR_DIR)/$*/flow && \
	  MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  LQ_REPO=$(CURDIR) LQ_UNIT=$* LQ_UNIT_NETLIST=$(abspath $(PNR_DIR)/$*/synth/$(call lq_unit_top,$*).v) \
	  OPENROAD_EXE=$(PNR_ROUTER) NUM_CORES=$(PNR_CORES) WORK_HOME=. \
	  $(or $(call lq_unit_stage,$*),finish) > flow.log 2>&1 \
	  || { echo "FAIL   pnr $*: layout, see $(PNR_DIR)/$*/flow/flow.log"; exit 1; }; \
	  echo $$(( $$(date +%s) - start )) > seconds
	@echo "pnr $*: layout ended at $(or $(call lq_unit_stage,$*),finish)"

# ----------------------------------------------------------------------------
# Equivalence of the routed netlist
# ----------------------------------------------------------------------------
# eqcheck refuses links and inputs in its own folder, so the files are
# copied one folder below the job. Only exit 0 counts as proved.
#
# The control rule is on for every unit. With several clocks it needs the
# registers paired one to one, so the units of PNR_KEEP_REGS, whose synthesis
# keeps every register, are proved register by register. The platform's
# flip-flops are then read from a copy of their library whose state is the
# stored value rather than its complement (section 5.1 of README.rst).
PNR_EQ_MAC     = ['clk', 'phy_rx_clk', 'phy_tx_clk']
PNR_EQ_CORE    = ['clk']
PNR_EQ_CLOCKS  = $(if $(call lq_unit_phy,$(1)),$(PNR_EQ_MAC),$(PNR_EQ_CORE))
PNR_EQ_PAIRED  = $(filter $(1),$(PNR_KEEP_REGS))

$(addprefix pnr-eq-,$(LQ_PNR_UNITS)): pnr-eq-%:
	@final=$(PNR_DIR)/$*/flow/results/asap7/$*/base/6_final.v; \
	  test -s $$final || { echo "FAIL   pnr $*: no routed netlist $$final"; exit 1; }; \
	  rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in && \
	  cp $$final $(PNR_DIR)/$*/eq/in/routed.v && \
	  cp $(PNR_DIR)/$*/synth/ref.v $(PNR_DIR)/$*/synth/ref.v.boxes $(PNR_DIR)/$*/eq/in/ && \
	  cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/stages
	@libs=""; for lib in $(PNR_LIBS); do \
	  if [ -n "$(call PNR_EQ_PAIRED,$*)" ] && [[ $$lib == *_SEQ_* ]]; then \
	    python3 tools/true_state_lib.py $$lib $(PNR_DIR)/$*/eq/in/seq.lib > /dev/null || exit 1; \
	    lib=in/seq.lib; fi; \
	  libs="$$libs'$$lib', "; done; \
	 { echo "input_paths:"; \
	   echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	   echo "  - ['in/routed.v', 'in/ref.v.boxes']"; \
	   echo "verilog_design1_top: '$(call lq_unit_top,$*)'"; \
	   echo "verilog_design2_top: '$(call lq_unit_top,$*)'"; \
	   echo "liberty_files: [$${libs%, }]"; \
	   $(if $(call PNR_EQ_PAIRED,$*),echo "registers: paired";) \
	   echo "mode: replace"; \
	   echo "golden_x: free"; \
	   echo "coarse_cells: true"; \
	   echo "clock: $(call PNR_EQ_CLOCKS,$*)"; \
	   echo "hints: ['in/stages']"; \
	   echo "report_json: 'report.json'"; \
	   echo "budget_wall_s: $(PNR_EQ_WALL)"; \
	 } > $(PNR_DIR)/$*/eq/job.yaml
	@cd $(PNR_DIR)/$*/eq && start=$$(date +%s); \
	  eqcheck --config job.yaml > eqcheck.log 2>&1; code=$$?; \
	  echo $$(( $$(date +%s) - start )) > seconds; \
	  echo "$$code" > exit_code; \
	  if grep -q "^control_rule: off" job.yaml; then echo off; else echo on; fi > rule; \
	  if [ $$code -eq 0 ]; then echo "pnr $*: routed netlist equal to the RTL"; \
	  else echo "FAIL   pnr $*: equivalence exit $$code, see $(PNR_DIR)/$*/eq/eqcheck.log"; exit 1; fi


# ----------------------------------------------------------------------------
# Whole-switch netlist in the simulator
# ----------------------------------------------------------------------------
# The netlist of make synth (default build) replaces the RTL, with the
# platform's cell models, without their timing, and the macro models. The
# bring-up test must pass, and the reset test must see every control output
# known after reset from unknown values.
GLS_DIR     := $(BUILD)/gls
GLS_NETLIST ?= $(SYNTH_DIR)/default/lq_top.v
GLS_CELLS   := $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
               $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_TESTS   := bringup:tb_bringup:dv/top/tb_bringup.sv reset:tb_gls_reset:dv/gls/tb_gls_reset.sv

.PHONY: gls

gls:
	@test -s $(GLS_NETLIST) || { echo "FAIL   gls: no netlist $(GLS_NETLIST), run make synth"; exit 1; }
	@mkdir -p $(GLS_DIR); status=0; \
	for test in $(GLS_TESTS); do \
	  IFS=: read -r name top source <<< "$$test"; \
	  { echo "+incdir+rtl/include"; echo "$(GLS_NETLIST)"; \
	    for cell in $(GLS_CELLS); do echo "-v $$cell"; done; \
	    echo "-f rtl/common/macro_models/macro_models.f"; echo "$$source"; } > $(GLS_DIR)/$$name.f; \
	  poppy sim -f $(GLS_DIR)/$$name.f --top $$top --seed 1 --timescale 1ns/1ps -nospecify \
	    > $(GLS_DIR)/$$name.log 2>&1; code=$$?; \
	  if [ $$code -eq 0 ] && grep -q "^TEST PASSED" $(GLS_DIR)/$$name.log \
	     && ! grep -q "TEST FAILED" $(GLS_DIR)/$$name.log; then echo "PASS   gls $$name"; \
	  else echo "FAIL   gls $$name (exit $$code), see $(GLS_DIR)/$$name.log"; status=1; fi; \
	done; exit $$status
