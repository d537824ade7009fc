// ============================================================================
// tb_lq_mac.f : sources of the MAC unit test
// ============================================================================
+incdir+rtl/include
rtl/common/lq_sync_bit.v
rtl/common/lq_rst_sync.v
rtl/common/lq_cdc_guard.v
rtl/common/lq_sync_toggle.v
rtl/common/lq_async_fifo.v
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
-f rtl/mac/mac.f
dv/checkers/lq_common_async_fifo_chk.sv
dv/checkers/lq_common_sync_toggle_chk.sv
dv/checkers/lq_mac_chk.sv
dv/unit/mac/tb_lq_mac.sv
