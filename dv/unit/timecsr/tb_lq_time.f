// ============================================================================
// tb_lq_time.f : sources of the time base unit test
// ============================================================================
+incdir+rtl/include
rtl/common/lq_sync_bit.v
rtl/time/lq_time_fifo.v
rtl/time/lq_time_base.v
rtl/time/lq_time_sfd.v
rtl/time/lq_time_evt.v
rtl/time/lq_time_tsf.v
rtl/time/lq_time.v
dv/checkers/lq_time_chk.sv
dv/unit/timecsr/tb_lq_time.sv
