# ============================================================================
# lq_oq_free.sby : proofs of the descriptor free list
# ============================================================================
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal lq_oq_free_formal.v
read_verilog -I. lq_oq_free.v lq_ram_1p.v
hierarchy -top lq_oq_free_formal
proc
flatten
memory_map
tcl lq_formal_words.tcl lq_oq_free_formal stack_words dut.stack_q 4 11
tcl lq_formal_words.tcl lq_oq_free_formal spill_words dut.u_spill.g_flops.storage_q 8 11
cd lq_oq_free_formal
connect -set bump_count dut.bump_q
connect -set stack_depth dut.depth_q
connect -set refill_pending dut.refill_q
connect -set spill_rd_ptr dut.rd_ptr_q
connect -set spill_wr_ptr dut.wr_ptr_q
connect -set spill_count dut.spill_q
connect -set spill_rdata dut.u_spill.g_flops.rdata_q
cd ..
prep -top lq_oq_free_formal
check -assert

[files]
lq_formal_words.tcl
lq_oq_free_formal.v
../rtl/oq/lq_oq_free.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh
