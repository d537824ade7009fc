// ============================================================================
// gate.f : lq_gate sources
// ============================================================================
rtl/gate/lq_gate_rem.v
rtl/gate/lq_gate_win.v
rtl/gate/lq_gate_fetch.v
rtl/gate/lq_gate_regs.v
rtl/gate/lq_gate_walk.v
rtl/gate/lq_gate_port.v
rtl/gate/lq_gate_reply.v
rtl/gate/lq_gate.v
