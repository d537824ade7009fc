// ============================================================================
// tb_lq_gate.f : sources of the gate list unit test
// ============================================================================
+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/unit/sched
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/gate/lq_gate_rem.v
rtl/gate/lq_gate_win.v
rtl/gate/lq_gate_fetch.v
rtl/gate/lq_gate_regs.v
rtl/gate/lq_gate_walk.v
rtl/gate/lq_gate_port.v
rtl/gate/lq_gate_reply.v
rtl/gate/lq_gate.v
dv/checkers/lq_gate_chk.sv
dv/unit/sched/tb_lq_gate.sv
