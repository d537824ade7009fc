// ============================================================================
// egr.f : lq_egr sources
// ============================================================================
rtl/egr/lq_egr_port.v
rtl/egr/lq_egr.v
