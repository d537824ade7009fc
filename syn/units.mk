# ============================================================================
# units.mk : the units that are laid out, one run each
# ============================================================================
# Each run names its module, its parameters, the PHY clock period of an
# lq_mac_port run, and where a run needs them its own floorplan settings and
# flow variables. The parameters are those of the default build. Every run
# goes to the finished layout.

LQ_PNR_UNITS = lq_csr lq_mac_1g lq_mac_10g lq_fwd lq_psfp lq_egr lq_parse \
               lq_time lq_buf lq_oq_1g lq_oq_10g lq_oq_host lq_oq_regs \
               lq_gate_port lq_gate_rem lq_gate_reply lq_tsel_1g lq_tsel_10g \
               lq_tsel_host lq_tsel_regs

# ----------------------------------------------------------------------------
# Modules and parameters
# ----------------------------------------------------------------------------
LQ_TOP_lq_mac_1g       = lq_mac_port
LQ_TOP_lq_mac_10g      = lq_mac_port
LQ_PARAMS_lq_mac_1g    = KIND=0
LQ_PARAMS_lq_mac_10g   = KIND=1
LQ_PARAMS_lq_parse     = LQ_HAS_PSFP=1
LQ_PARAMS_lq_psfp      = LQ_HAS_PSFP=1
LQ_PARAMS_lq_csr       = LQ_HAS_PSFP=1 LQ_HAS_CBS=1

# lq_oq is laid out as one port of each kind and its register block
LQ_TOP_lq_oq_1g        = lq_oq_port
LQ_TOP_lq_oq_10g       = lq_oq_port
LQ_TOP_lq_oq_host      = lq_oq_port
LQ_PARAMS_lq_oq_1g     = PORT=0 DEPTH=1024
LQ_PARAMS_lq_oq_10g    = PORT=8 DEPTH=2048
LQ_PARAMS_lq_oq_host   = PORT=10 DEPTH=1024

# lq_tsel is laid out as one port of each kind and its register block
LQ_TOP_lq_tsel_1g      = lq_tsel_port
LQ_TOP_lq_tsel_10g     = lq_tsel_port
LQ_TOP_lq_tsel_host    = lq_tsel_port
LQ_TOP_lq_tsel_regs    = lq_tsel_regs
LQ_PARAMS_lq_tsel_1g   = PORT=0 HAS_CBS=1
LQ_PARAMS_lq_tsel_10g  = PORT=8 HAS_CBS=1
LQ_PARAMS_lq_tsel_host = PORT=10 HAS_CBS=1
LQ_PARAMS_lq_tsel_regs = LQ_HAS_CBS=1

# ----------------------------------------------------------------------------
# Floorplans
# ----------------------------------------------------------------------------
# The macros of lq_psfp are set with their pins between M5 tracks, as
# syn/macro_pins.tcl describes. The meter state's register files may face
# each other with their pin edges, so the halo across those edges is wide.
LQ_HALO_lq_psfp        = 8 3
LQ_FLOW_lq_psfp        = POST_MACRO_PLACE_TCL=$(LQ_REPO)/syn/macro_pins.tcl

# The pin count sets the die of these runs. A port has some 4,800 pins and
# the register block some 10,300, and the pin placer takes every second
# track of the die's edge, about 10.4 pins per um.
LQ_UTIL_lq_tsel_1g     = 35
LQ_UTIL_lq_tsel_10g    = 35
LQ_UTIL_lq_tsel_host   = 35
LQ_UTIL_lq_tsel_regs   = 6

# lq_oq_regs has 6,150 ports on 1,620 um2 of cells, lq_gate_rem 1,859 on
# 400 um2 and lq_gate_reply 465 on 31 um2, so their dies too are sized by
# the pin edge.
LQ_UTIL_lq_oq_regs     = 5
LQ_UTIL_lq_gate_rem    = 20
LQ_UTIL_lq_gate_reply  = 5

# Hold repair pads the inputs that a port registers after a wide add. With
# no setup margin it takes the shared tail of the add's long path down to
# zero slack before detailed routing, and the 1G port then missed setup by
# 20.9 ps after routing. A margin keeps its buffers off that tail.
LQ_FLOW_lq_tsel_1g     = SETUP_SLACK_MARGIN=100
LQ_FLOW_lq_tsel_10g    = SETUP_SLACK_MARGIN=100
LQ_FLOW_lq_tsel_host   = SETUP_SLACK_MARGIN=100

# lq_buf places its RAM macros in columns and its clock pin by its own
# scripts, with the core sized for the columns and their channels. Its
# macros are then set with their pins between M5 tracks, as for lq_psfp.
# Its other pins keep to the top and bottom edges, because wires from the
# left and right edges would have to cross the macro columns, where only M5
# to M7 are free.
LQ_UTIL_lq_buf         = 55
LQ_FLOW_lq_buf         = MACRO_PLACEMENT_TCL=$(LQ_REPO)/syn/lq_buf_macros.tcl \
                         POST_MACRO_PLACE_TCL=$(LQ_REPO)/syn/macro_pins.tcl \
                         IO_CONSTRAINTS=$(LQ_REPO)/syn/lq_buf_pins.tcl
LQ_PINS_lq_buf         = -exclude left:* -exclude right:*

# ----------------------------------------------------------------------------
# PHY clocks
# ----------------------------------------------------------------------------
LQ_PHY_lq_mac_1g       = 8000
LQ_PHY_lq_mac_10g      = 6400

lq_unit_top     = $(or $(LQ_TOP_$(1)),$(1))
lq_unit_params  = $(LQ_PARAMS_$(1))
lq_unit_phy     = $(LQ_PHY_$(1))
lq_unit_util    = $(or $(LQ_UTIL_$(1)),50)
lq_unit_density = $(or $(LQ_DENSITY_$(1)),0.60)
lq_unit_halo    = $(or $(LQ_HALO_$(1)),2 2)
lq_unit_flow    = $(LQ_FLOW_$(1))
lq_unit_pins    = $(LQ_PINS_$(1))
lq_unit_stage   = $(LQ_STAGE_$(1))
