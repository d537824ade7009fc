# ============================================================================
# M24.sby : packet RAM write data default, never written
# ============================================================================
# gate: rtl/buf/lq_buf_slot.v rtl/buf/lq_buf.v
# b_wr_data reaches only c_pkt_wdata_q, the packet RAM's write data, which
# is loaded at every edge. The check shows, in the design and in the
# mutant, that the RAM never writes in a cycle whose write data came from
# the default. M24-flops.sby and M24-macros.sby show that the RAM ignores
# its write data in every other cycle, so the default can never be seen.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I @ROOT@/rtl/include -I @ROOT@/rtl/buf --top lq_m24_check @ROOT@/rtl/buf/lq_buf_cal.v @ROOT@/rtl/buf/lq_buf_wreng.v @ROOT@/rtl/buf/lq_buf_rdeng.v @ROOT@/rtl/buf/lq_buf_free.v @ROOT@/rtl/buf/lq_buf_walker.v @ROOT@/rtl/buf/lq_buf_admit.v @ROOT@/rtl/buf/lq_buf_charge.v @ROOT@/rtl/buf/lq_buf_commit.v @ROOT@/rtl/buf/lq_buf_regs.v @GATE@/lq_buf_slot.v @GATE@/lq_buf.v @ROOT@/dv/mutants/equiv/M24_check.sv
prep -top lq_m24_check
