# ============================================================================
# M36.ys : selection register read decode, equal to the design
# ============================================================================
# gate: rtl/tsel/lq_tsel_regs.v
# The mutant also loads the read data in idle cycles and in write answers.
# The register bus takes that data only with the answer to a read, which
# the pair shows as read_view, so the read data register itself is left
# unmatched. The register block is compared on its own, because lq_tsel
# passes its outputs straight to the ports and the bus. One step of
# unrolling reaches the read that an answer follows.
read_verilog -sv -I @ROOT@/rtl/include @ROOT@/rtl/tsel/lq_tsel_regs.v
read_verilog -sv -I @ROOT@/rtl/include @GATE@/lq_tsel_regs.v
read_verilog -sv @ROOT@/dv/mutants/equiv/M36_pair.sv
hierarchy -check
proc
flatten
opt_clean
async2sync
equiv_make -blacklist @ROOT@/dv/mutants/equiv/M36.unmatched lq_m36_original lq_m36_mutant equiv
hierarchy -top equiv
equiv_simple -seq 1
equiv_induct
equiv_status -assert
