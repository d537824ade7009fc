// ============================================================================
// csr.f : register slave and host port sources
// ============================================================================
rtl/csr/lq_csr_skid.v
rtl/csr/lq_csr_host_rx.v
rtl/csr/lq_csr_host_tx.v
rtl/csr/lq_csr.v
