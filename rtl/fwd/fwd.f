// ============================================================================
// fwd.f : forwarding stage sources
// ============================================================================
rtl/fwd/lq_fwd_mact_rule.v
rtl/fwd/lq_fwd_mact.v
rtl/fwd/lq_fwd.v
