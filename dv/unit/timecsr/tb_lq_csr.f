// ============================================================================
// tb_lq_csr.f : sources of the register slave unit test
// ============================================================================
+incdir+rtl/include
rtl/csr/lq_csr_skid.v
rtl/csr/lq_csr_host_rx.v
rtl/csr/lq_csr_host_tx.v
rtl/csr/lq_csr.v
dv/checkers/lq_csr_chk.sv
dv/unit/timecsr/tb_lq_csr.sv
