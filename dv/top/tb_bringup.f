// ============================================================================
// tb_bringup.f : sources of the whole-switch bring-up test
// ============================================================================
-f rtl/lq_rtl.f
-f dv/checkers/lq_checkers.f
dv/top/tb_bringup.sv
