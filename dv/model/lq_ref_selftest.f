// ============================================================================
// lq_ref_selftest.f : sources of the reference model self-test
// ============================================================================
dv/model/lq_ref.c
dv/model/lq_ref_psfp.c
dv/model/lq_ref_sched.c
dv/model/lq_ref_shaper.c
dv/model/lq_ref_selftest.c
