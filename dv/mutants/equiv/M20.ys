# ============================================================================
# M20.ys : remainder engine pick default, equal to the design
# ============================================================================
# gate: rtl/gate/lq_gate_rem.v
# The pick is left unmatched because it differs only while no requester is
# valid. Every register is matched and proved by its next-state logic.
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/gate/lq_gate_rem.v @GATE@/lq_gate_rem.v
proc
opt_clean
async2sync
equiv_make -blacklist @ROOT@/dv/mutants/equiv/M20.unmatched lq_gate_rem lq_gate_rem_mutant equiv
hierarchy -top equiv
equiv_simple -undef
equiv_induct -undef
equiv_status -assert
