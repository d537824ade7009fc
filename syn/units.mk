# ============================================================================
# units.mk : the units that are laid out, one run each
# ============================================================================
# Each run names its module, its parameters, the PHY clock period of an
# lq_mac_port run, and where a run needs them its own floorplan settings and
# flow variables. The parameters are those of the default build. Every run
# goes to the finished layout.

LQ_PNR_UNITS = lq_csr lq_mac_1g lq_mac_10g lq_fwd lq_psfp lq_egr lq_parse \
               lq_time lq_buf lq_oq_1g lq_oq_10g lq_oq_host lq_oq_regs \
               lq_gate_port lq_gate_rem lq_gate_reply lq_tsel

# ----------------------------------------------------------------------------
# Modules and parameters
# ----------------------------------------------------------------------------
LQ_TOP_lq_mac_1g     = lq_mac_port
LQ_TOP_lq_mac_10g    = lq_mac_port
LQ_TOP_lq_oq_1g      = lq_oq_port
LQ_TOP_lq_oq_10g     = lq_oq_port
LQ_TOP_lq_oq_host    = lq_oq_port
LQ_PARAMS_lq_mac_1g  = KIND=0
LQ_PARAMS_lq_mac_10g = KIND=1
LQ_PARAMS_lq_parse   = LQ_HAS_PSFP=1
LQ_PARAMS_lq_psfp    = LQ_HAS_PSFP=1
LQ_PARAMS_lq_tsel    = LQ_HAS_CBS=1
LQ_PARAMS_lq_csr     = LQ_HAS_PSFP=1 LQ_HAS_CBS=1
LQ_PARAMS_lq_oq_1g   = PORT=0 DEPTH=1024
LQ_PARAMS_lq_oq_10g  = PORT=8 DEPTH=2048
LQ_PARAMS_lq_oq_host = PORT=10 DEPTH=1024

# ----------------------------------------------------------------------------
# Floorplans
# ----------------------------------------------------------------------------
# The macros of lq_psfp are set with their pins between M5 tracks, as
# syn/macro_pins.tcl describes. The meter state's register files may face
# each other with their pin edges, so the halo across those edges is wide.
LQ_HALO_lq_psfp      = 8 3
LQ_FLOW_lq_psfp      = POST_MACRO_PLACE_TCL=$(LQ_REPO)/syn/macro_pins.tcl

# ----------------------------------------------------------------------------
# PHY clocks
# ----------------------------------------------------------------------------
LQ_PHY_lq_mac_1g     = 8000
LQ_PHY_lq_mac_10g    = 6400

# ----------------------------------------------------------------------------
# Floorplans
# ----------------------------------------------------------------------------
# lq_oq_regs has 6,150 ports and 1,620 um2 of cells. Its die is set by the
# pins, which take every second track of the edge, not by the cells.
LQ_UTIL_lq_oq_regs   = 5
# lq_gate_rem has 1,859 ports on 400 um2 of cells and lq_gate_reply 465 on
# 31 um2, so their dies too are sized by the pin edge.
LQ_UTIL_lq_gate_rem  = 20
LQ_UTIL_lq_gate_reply = 5

lq_unit_top     = $(or $(LQ_TOP_$(1)),$(1))
lq_unit_params  = $(LQ_PARAMS_$(1))
lq_unit_phy     = $(LQ_PHY_$(1))
lq_unit_util    = $(or $(LQ_UTIL_$(1)),50)
lq_unit_density = $(or $(LQ_DENSITY_$(1)),0.60)
lq_unit_halo    = $(or $(LQ_HALO_$(1)),2 2)
lq_unit_flow    = $(LQ_FLOW_$(1))
lq_unit_stage   = $(LQ_STAGE_$(1))
