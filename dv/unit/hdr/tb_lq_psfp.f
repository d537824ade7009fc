// ============================================================================
// tb_lq_psfp.f : sources of the stream filter stage unit test
// ============================================================================
+incdir+rtl/include
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/common/lq_ram_regfile_tile.v
rtl/common/lq_ram_1r1w.v
rtl/psfp/lq_psfp_count.v
rtl/psfp/lq_psfp_meter_calc.v
rtl/psfp/lq_psfp_meter.v
rtl/psfp/lq_psfp_sgate_walk.v
rtl/psfp/lq_psfp_sgate_engine.v
rtl/psfp/lq_psfp_sgate.v
rtl/psfp/lq_psfp.v
dv/checkers/lq_psfp_chk.sv
dv/checkers/lq_psfp_meter_chk.sv
dv/checkers/lq_psfp_sgate_chk.sv
dv/unit/hdr/tb_lq_psfp.sv
