// ============================================================================
// tb_psfp_meter_model.f : flow meter unit against the reference model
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

// reference model, built with the register header and zlib
dv/model/lq_ref.c
dv/model/lq_ref_psfp.c
dv/model/lq_ref_sched.c
dv/model/lq_ref_shaper.c
-CFLAGS -I${PWD}/sw
-CFLAGS -I${PWD}/dv/model
-LDFLAGS -lz

dv/unit/psfp/tb_psfp_meter_model.sv
