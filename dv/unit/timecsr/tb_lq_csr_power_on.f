// ============================================================================
// tb_lq_csr_power_on.f : sources of the power-on reset test of lq_csr
// ============================================================================
+incdir+rtl/include
rtl/common/lq_rst_sync.v
rtl/csr/lq_csr_skid.v
rtl/csr/lq_csr_host_rx.v
rtl/csr/lq_csr_host_tx.v
rtl/csr/lq_csr.v
dv/checkers/lq_csr_chk.sv
dv/unit/timecsr/tb_lq_csr_power_on.sv
