// ============================================================================
// tb_lq_tsel.f : sources of the transmission selection unit test
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/unit/sched
rtl/tsel/lq_tsel_queue.v
rtl/tsel/lq_tsel_shaper.v
rtl/tsel/lq_tsel_port.v
rtl/tsel/lq_tsel_regs.v
rtl/tsel/lq_tsel.v
dv/checkers/lq_tsel_chk.sv
dv/unit/sched/tb_lq_tsel.sv
