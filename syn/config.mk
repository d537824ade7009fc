# ============================================================================
# config.mk : flow settings of one unit on ASAP7
# ============================================================================
# The make variables LQ_UNIT (a run of units.mk), LQ_UNIT_NETLIST (its
# synthesized netlist) and LQ_REPO (the tree) choose the unit.

include $(LQ_REPO)/syn/units.mk

export PLATFORM          = asap7
export DESIGN_NAME       = $(call lq_unit_top,$(LQ_UNIT))
export DESIGN_NICKNAME   = $(LQ_UNIT)
export LQ_PHY_PERIOD     = $(call lq_unit_phy,$(LQ_UNIT))

# ----------------------------------------------------------------------------
# Netlist and constraints
# ----------------------------------------------------------------------------
export SYNTH_NETLIST_FILES = $(LQ_UNIT_NETLIST)
export SDC_FILE            = $(LQ_REPO)/syn/lq_unit.sdc

# ----------------------------------------------------------------------------
# RAM macros
# ----------------------------------------------------------------------------
# Every macro of the RAM wrappers is listed for every unit. A unit that
# places none of them reads the views and leaves them unused.
LQ_MACROS = fakeram7_256x256 fakeram7_2048x39 fakeram7_256x32 fakeram7_256x34 \
            fakeram7_128x64 fakeram7_64x256 fakeram7_64x21 fakeram7_64x25 \
            fakeram7_64x28 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46

export ADDITIONAL_LEFS = $(foreach macro,$(LQ_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(LQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# The macros have no empty GDS views of their own
export GDS_ALLOW_EMPTY  = fake.*
export MACRO_PLACE_HALO = $(call lq_unit_halo,$(LQ_UNIT))

# ----------------------------------------------------------------------------
# Corners
# ----------------------------------------------------------------------------
# The macros have one library, which serves at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# ----------------------------------------------------------------------------
# Floorplan and placement
# ----------------------------------------------------------------------------
export CORE_UTILIZATION  = $(call lq_unit_util,$(LQ_UNIT))
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
export PLACE_DENSITY     = $(call lq_unit_density,$(LQ_UNIT))

export PRE_FLOORPLAN_TCL  = $(LQ_REPO)/syn/floorplan_pre.tcl
export POST_FLOORPLAN_TCL = $(LQ_REPO)/syn/floorplan_post.tcl

# ----------------------------------------------------------------------------
# Flow variables of one run
# ----------------------------------------------------------------------------
# LQ_FLOW_<run> in units.mk lists NAME=VALUE settings of the stock flow that
# only that run needs.
$(foreach setting,$(call lq_unit_flow,$(LQ_UNIT)),$(eval export $(setting)))

# LQ_PINS_<run> holds further options of the pin placement, which may
# contain spaces.
ifneq ($(strip $(call lq_unit_pins,$(LQ_UNIT))),)
export PLACE_PINS_ARGS = $(call lq_unit_pins,$(LQ_UNIT))
endif

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------
export POST_FINAL_REPORT_TCL = $(LQ_REPO)/syn/corner_report.tcl
