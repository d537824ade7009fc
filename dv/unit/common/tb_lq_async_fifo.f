// ============================================================================
// tb_lq_async_fifo.f : sources of the async_fifo unit test
// ============================================================================
rtl/common/lq_sync_bit.v
rtl/common/lq_rst_sync.v
rtl/common/lq_cdc_guard.v
rtl/common/lq_async_fifo.v
dv/checkers/lq_common_async_fifo_chk.sv
dv/unit/common/tb_lq_async_fifo.sv
