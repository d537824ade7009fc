// ============================================================================
// lq_ref_sched_selftest.f : sources of the scheduling self-test of the model
// ============================================================================
dv/model/lq_ref.c
dv/model/lq_ref_psfp.c
dv/model/lq_ref_sched.c
dv/model/lq_ref_shaper.c
dv/model/lq_ref_sched_selftest.c
