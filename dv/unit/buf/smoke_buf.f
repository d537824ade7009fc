// ============================================================================
// smoke_buf.f : sources of the shared buffer bring-up test
// ============================================================================
+incdir+rtl/include
+incdir+rtl/buf
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/buf/lq_buf_cal.v
rtl/buf/lq_buf_wreng.v
rtl/buf/lq_buf_rdeng.v
rtl/buf/lq_buf_free.v
rtl/buf/lq_buf_walker.v
rtl/buf/lq_buf_admit.v
rtl/buf/lq_buf_charge.v
rtl/buf/lq_buf_commit.v
rtl/buf/lq_buf_regs.v
rtl/buf/lq_buf_slot.v
rtl/buf/lq_buf.v
dv/checkers/lq_buf_chk.sv
dv/unit/buf/smoke_buf_tb.sv
