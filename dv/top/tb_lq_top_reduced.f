// ============================================================================
// tb_lq_top_reduced.f : top-level testbench, build without PSFP and shaper
// ============================================================================
+define+LQ_TB_REDUCED
-f dv/top/tb_lq_top.f
