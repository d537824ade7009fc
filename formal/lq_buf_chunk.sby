# ============================================================================
# lq_buf_chunk.sby : proofs of chunk release through the slot pipeline
# ============================================================================
[tasks]
prove
prove16
cover

[options]
prove: mode prove
prove: depth 1
prove16: mode prove
prove16: depth 1
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc yices
prove16: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal -I. lq_buf_chunk_formal.v
read_verilog -I. lq_buf_cal.v lq_buf_slot.v lq_buf_free.v lq_ram_1p.v
prove: hierarchy -top lq_buf_chunk_formal
prove16: hierarchy -top lq_buf_chunk_formal -chparam CHUNKS 16
cover: hierarchy -top lq_buf_chunk_formal -chparam CHUNKS 16
proc
flatten
memory_map
prove: tcl lq_formal_words.tcl lq_buf_chunk_formal fifo_words u_free.u_fifo_ram.g_flops.storage_q 64 6
prove: tcl lq_formal_words.tcl lq_buf_chunk_formal push_words u_free.pushq_q 8 6
prove: tcl lq_formal_words.tcl lq_buf_chunk_formal done_words u_free.u_done_ram.g_flops.storage_q 64 2
prove: tcl lq_formal_words.tcl lq_buf_chunk_formal wb_chunks u_free.wbq_chunk_q 16 6
prove16: tcl lq_formal_words.tcl lq_buf_chunk_formal fifo_words u_free.u_fifo_ram.g_flops.storage_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_chunk_formal fifo_words u_free.u_fifo_ram.g_flops.storage_q 16 4
prove16: tcl lq_formal_words.tcl lq_buf_chunk_formal push_words u_free.pushq_q 8 4
cover: tcl lq_formal_words.tcl lq_buf_chunk_formal push_words u_free.pushq_q 8 4
prove16: tcl lq_formal_words.tcl lq_buf_chunk_formal done_words u_free.u_done_ram.g_flops.storage_q 16 2
cover: tcl lq_formal_words.tcl lq_buf_chunk_formal done_words u_free.u_done_ram.g_flops.storage_q 16 2
prove16: tcl lq_formal_words.tcl lq_buf_chunk_formal wb_chunks u_free.wbq_chunk_q 16 4
cover: tcl lq_formal_words.tcl lq_buf_chunk_formal wb_chunks u_free.wbq_chunk_q 16 4
tcl lq_formal_words.tcl lq_buf_chunk_formal wb_values u_free.wbq_value_q 16 2
cd lq_buf_chunk_formal
connect -set bump_count u_free.bump_q
connect -set fifo_rd_ptr u_free.rd_ptr_q
connect -set fifo_wr_ptr u_free.wr_ptr_q
connect -set fifo_count u_free.fifo_count_q
connect -set push_head u_free.pushq_head_q
connect -set push_tail u_free.pushq_tail_q
connect -set push_count u_free.pushq_count_q
connect -set wb_head u_free.wbq_head_q
connect -set wb_tail u_free.wbq_tail_q
connect -set wb_count u_free.wbq_count_q
connect -set sweep_count u_free.sweep_q
connect -set done_rdata u_free.u_done_ram.g_flops.rdata_q
connect -set unit_rel_d u_free.rel_d_q
connect -set unit_multi_d u_free.rel_multi_d_q
connect -set unit_chunk_d u_free.rel_chunk_d_q
connect -set unit_copies_d u_free.rel_copies_d_q
connect -set unit_count_d u_free.rel_count_d_q
connect -set slot_owner_c u_slot.pop_owner_c_q
cd ..
prep -top lq_buf_chunk_formal
check -assert

[files]
lq_formal_words.tcl
lq_buf_chunk_formal.v
../rtl/buf/lq_buf_cal.v
../rtl/buf/lq_buf_slot.v
../rtl/buf/lq_buf_free.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh
../rtl/include/lq_calendar.vh

# The proof runs at 64 chunks. The 16-chunk proof and the cover run use the
# smaller size so that the free list sweep ends within the cover depth.
