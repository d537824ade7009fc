// ============================================================================
// tb_buf.f : sources of the lq_buf unit testbench
// ============================================================================
+incdir+rtl/include
+incdir+rtl/buf
+incdir+dv/unit/buf
rtl/common/lq_sync_bit.v
rtl/common/lq_rst_sync.v
rtl/common/lq_cdc_guard.v
rtl/common/lq_sync_toggle.v
rtl/common/lq_async_fifo.v
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
-f rtl/buf/buf.f
dv/checkers/lq_buf_chk.sv
dv/unit/buf/tb_buf.sv
