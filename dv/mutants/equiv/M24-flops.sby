# ============================================================================
# M24-flops.sby : packet RAM as flops ignores write data without a write
# ============================================================================
# gate: rtl/buf/lq_buf_slot.v
# The flop array that simulation uses, at the packet RAM's size of 16,384
# words of 256 bits.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I @ROOT@/rtl/include --top lq_m24_ram_pair @ROOT@/rtl/common/lq_ram_1p.v @ROOT@/dv/mutants/equiv/M24_ram.sv
prep -top lq_m24_ram_pair
