// ============================================================================
// tb_lq_meter_pipe_macros.f : flow meter pipeline unit test on the macro models
// ============================================================================
+define+LQ_ASAP7_MACROS
-f rtl/common/macro_models/macro_models.f
-f dv/unit/hdr/tb_lq_meter_pipe.f
