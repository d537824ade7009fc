// ============================================================================
// time.f : time base sources
// ============================================================================
rtl/time/lq_time_fifo.v
rtl/time/lq_time_base.v
rtl/time/lq_time_sfd.v
rtl/time/lq_time_evt.v
rtl/time/lq_time_tsf.v
rtl/time/lq_time.v
