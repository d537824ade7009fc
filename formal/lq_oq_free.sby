# ============================================================================
# lq_oq_free.sby : proofs of the descriptor free list
# ============================================================================
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal lq_oq_free_formal.v
read_verilog -I. lq_oq_free.v lq_ram_1p.v
hierarchy -top lq_oq_free_formal
proc
flatten
connect -set spill_count dut.spill_q
prep -top lq_oq_free_formal
check -assert

[files]
lq_oq_free_formal.v
../rtl/oq/lq_oq_free.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh
