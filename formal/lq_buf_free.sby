# ============================================================================
# lq_buf_free.sby : proofs of the chunk free list
# ============================================================================
[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 11
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal lq_buf_free_formal.v
read_verilog lq_buf_free.v lq_ram_1p.v
prove: hierarchy -top lq_buf_free_formal -chparam CHUNKS 8 -chparam COPIES_W 2
bmc: hierarchy -top lq_buf_free_formal -chparam CHUNKS 16 -chparam COPIES_W 4
cover: hierarchy -top lq_buf_free_formal -chparam CHUNKS 16 -chparam COPIES_W 4
proc
flatten
memory_map
prove: tcl lq_formal_words.tcl lq_buf_free_formal fifo_words dut.u_fifo_ram.g_flops.storage_q 8 3
prove: tcl lq_formal_words.tcl lq_buf_free_formal push_words dut.pushq_q 8 3
prove: tcl lq_formal_words.tcl lq_buf_free_formal done_words dut.u_done_ram.g_flops.storage_q 8 2
prove: tcl lq_formal_words.tcl lq_buf_free_formal wb_chunks dut.wbq_chunk_q 16 3
prove: tcl lq_formal_words.tcl lq_buf_free_formal wb_values dut.wbq_value_q 16 2
bmc: tcl lq_formal_words.tcl lq_buf_free_formal fifo_words dut.u_fifo_ram.g_flops.storage_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_free_formal fifo_words dut.u_fifo_ram.g_flops.storage_q 16 4
bmc: tcl lq_formal_words.tcl lq_buf_free_formal push_words dut.pushq_q 8 4
cover: tcl lq_formal_words.tcl lq_buf_free_formal push_words dut.pushq_q 8 4
bmc: tcl lq_formal_words.tcl lq_buf_free_formal done_words dut.u_done_ram.g_flops.storage_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_free_formal done_words dut.u_done_ram.g_flops.storage_q 16 4
bmc: tcl lq_formal_words.tcl lq_buf_free_formal wb_chunks dut.wbq_chunk_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_free_formal wb_chunks dut.wbq_chunk_q 16 4
bmc: tcl lq_formal_words.tcl lq_buf_free_formal wb_values dut.wbq_value_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_free_formal wb_values dut.wbq_value_q 16 4
cd lq_buf_free_formal
connect -set bump_count dut.bump_q
connect -set fifo_rd_ptr dut.rd_ptr_q
connect -set fifo_wr_ptr dut.wr_ptr_q
connect -set fifo_count dut.fifo_count_q
connect -set push_head dut.pushq_head_q
connect -set push_tail dut.pushq_tail_q
connect -set push_count dut.pushq_count_q
connect -set wb_head dut.wbq_head_q
connect -set wb_tail dut.wbq_tail_q
connect -set wb_count dut.wbq_count_q
connect -set sweep_count dut.sweep_q
connect -set done_rdata dut.u_done_ram.g_flops.rdata_q
connect -set unit_rel_d dut.rel_d_q
connect -set unit_multi_d dut.rel_multi_d_q
connect -set unit_chunk_d dut.rel_chunk_d_q
connect -set unit_copies_d dut.rel_copies_d_q
connect -set unit_count_d dut.rel_count_d_q
cd ..
prep -top lq_buf_free_formal
check -assert

[files]
lq_formal_words.tcl
lq_buf_free_formal.v
../rtl/buf/lq_buf_free.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh

# The proof uses 8 chunks and copy counts up to 3. The bounded check uses 16
# chunks and the full 4-bit copy counts to a depth of 11 cycles. Pops and
# releases start in the second cycle after reset, while the done-count sweep
# goes on, so it covers 10 cycles of traffic.
