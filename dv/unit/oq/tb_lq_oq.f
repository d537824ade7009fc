// ============================================================================
// tb_lq_oq.f : sources of the output queue unit test
// ============================================================================
+incdir+rtl/include
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
-f rtl/oq/oq.f
dv/checkers/lq_oq_chk.sv
dv/unit/oq/tb_lq_oq.sv
