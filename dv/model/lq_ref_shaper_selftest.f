// ============================================================================
// lq_ref_shaper_selftest.f : sources of the credit shaper self-test
// ============================================================================
dv/model/lq_ref.c
dv/model/lq_ref_psfp.c
dv/model/lq_ref_sched.c
dv/model/lq_ref_shaper.c
dv/model/lq_ref_shaper_selftest.c
