// ============================================================================
// tb_lq_top.f : top-level testbench, default build
// ============================================================================
-f rtl/lq_rtl.f
-f dv/checkers/lq_checkers.f
-f dv/tb/lq_tb.f
+incdir+dv/top

// reference model, built with the register header and zlib
dv/model/lq_ref.c
dv/model/lq_ref_psfp.c
dv/model/lq_ref_sched.c
dv/model/lq_ref_shaper.c
-CFLAGS -I${PWD}/sw
-CFLAGS -I${PWD}/dv/model
-LDFLAGS -lz

dv/top/lq_top_ctl_if.sv
dv/top/lq_top_pkg.sv
dv/top/tb_lq_top.sv
