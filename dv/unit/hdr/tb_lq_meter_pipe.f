// ============================================================================
// tb_lq_meter_pipe.f : sources of the flow meter pipeline unit test
// ============================================================================
+incdir+rtl/include
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/common/lq_ram_regfile_tile.v
rtl/common/lq_ram_1r1w.v
rtl/psfp/lq_psfp_meter_calc.v
rtl/psfp/lq_psfp_meter.v
dv/checkers/lq_common_ram_1p_chk.sv
dv/checkers/lq_common_ram_1r1w_chk.sv
dv/checkers/lq_psfp_meter_chk.sv
dv/unit/hdr/tb_lq_meter_pipe.sv
