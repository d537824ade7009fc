// ============================================================================
// tsel.f : lq_tsel sources
// ============================================================================
rtl/tsel/lq_tsel_queue.v
rtl/tsel/lq_tsel_shaper.v
rtl/tsel/lq_tsel_port.v
rtl/tsel/lq_tsel_regs.v
rtl/tsel/lq_tsel.v
