// ============================================================================
// tb_lq_ram_1r1w_macros.f : sources of the 1R1W RAM unit test, macro build
// ============================================================================
+define+LQ_ASAP7_MACROS
-f rtl/common/macro_models/macro_models.f
-f dv/unit/common/tb_lq_ram_1r1w.f
