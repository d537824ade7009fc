// ============================================================================
// mac.f : lq_mac sources
// ============================================================================
rtl/mac/lq_mac_crc8.v
rtl/mac/lq_mac_gmii_rx.v
rtl/mac/lq_mac_gmii_tx.v
rtl/mac/lq_mac_xgmii_rx.v
rtl/mac/lq_mac_xgmii_tx.v
rtl/mac/lq_mac_rx_core.v
rtl/mac/lq_mac_tx_core.v
rtl/mac/lq_mac_rmon.v
rtl/mac/lq_mac_port.v
rtl/mac/lq_mac.v
