// ============================================================================
// psfp.f : stream filter stage sources
// ============================================================================
rtl/psfp/lq_psfp_count.v
rtl/psfp/lq_psfp_meter_calc.v
rtl/psfp/lq_psfp_meter.v
rtl/psfp/lq_psfp_sgate_walk.v
rtl/psfp/lq_psfp_sgate_engine.v
rtl/psfp/lq_psfp_sgate.v
rtl/psfp/lq_psfp.v
