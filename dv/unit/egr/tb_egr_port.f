// ============================================================================
// tb_egr_port.f : sources of the egress port unit test
// ============================================================================
+incdir+rtl/include
rtl/egr/lq_egr_port.v
dv/checkers/lq_egr_chk.sv
dv/unit/egr/tb_egr_port.sv
