// ============================================================================
// tb_lq_sync_toggle.f : sources of the sync_toggle unit test
// ============================================================================
rtl/common/lq_sync_bit.v
rtl/common/lq_rst_sync.v
rtl/common/lq_cdc_guard.v
rtl/common/lq_sync_toggle.v
dv/checkers/lq_common_sync_toggle_chk.sv
dv/unit/common/tb_lq_sync_toggle.sv
