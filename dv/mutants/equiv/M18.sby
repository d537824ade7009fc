# gate: rtl/mac/lq_mac_port.v
[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_verilog -I. lq_sync_bit.v lq_rst_sync.v lq_cdc_guard.v lq_async_fifo.v lq_sync_toggle.v lq_ram_1p.v lq_mac_crc8.v lq_mac_gmii_rx.v lq_mac_gmii_tx.v lq_mac_xgmii_rx.v lq_mac_xgmii_tx.v lq_mac_rx_core.v lq_mac_tx_core.v lq_mac_rmon.v lq_mac_port.v
read_verilog -I. @GATE@/lq_mac_port.v
chparam -set KIND 0 lq_mac_port lq_mac_port_mutant
hierarchy -check
proc
flatten lq_mac_port lq_mac_port_mutant
miter -equiv -flatten -make_assert lq_mac_port lq_mac_port_mutant miter
read_verilog -formal lq_formal_clocks.v lq_mac_port_env.v
hierarchy -top lq_mac_port_env
proc
flatten
memory_map
setundef -undriven -anyseq
opt_merge -share_all
opt -full
opt_merge -share_all
opt -full
opt_clean
prep -top lq_mac_port_env

[files]
@ROOT@/rtl/common/lq_sync_bit.v
@ROOT@/rtl/common/lq_rst_sync.v
@ROOT@/rtl/common/lq_cdc_guard.v
@ROOT@/rtl/common/lq_async_fifo.v
@ROOT@/rtl/common/lq_sync_toggle.v
@ROOT@/rtl/common/lq_ram_1p.v
@ROOT@/rtl/mac/lq_mac_crc8.v
@ROOT@/rtl/mac/lq_mac_gmii_rx.v
@ROOT@/rtl/mac/lq_mac_gmii_tx.v
@ROOT@/rtl/mac/lq_mac_xgmii_rx.v
@ROOT@/rtl/mac/lq_mac_xgmii_tx.v
@ROOT@/rtl/mac/lq_mac_rx_core.v
@ROOT@/rtl/mac/lq_mac_tx_core.v
@ROOT@/rtl/mac/lq_mac_rmon.v
@ROOT@/rtl/mac/lq_mac_port.v
@ROOT@/rtl/include/lq_defs.vh
@ROOT@/rtl/include/lq_regs.vh
@ROOT@/formal/lq_formal_clocks.v
@ROOT@/dv/mutants/equiv/lq_mac_port_env.v
