// ============================================================================
// tb_lq_fwd.f : sources of the forwarding stage unit test
// ============================================================================
+incdir+rtl/include
+incdir+rtl/fwd
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/fwd/lq_fwd_mact_rule.v
rtl/fwd/lq_fwd_mact.v
rtl/fwd/lq_fwd.v
dv/checkers/lq_fwd_chk.sv
dv/unit/hdr/tb_lq_fwd.sv
