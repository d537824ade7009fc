# ============================================================================
# M24-macros.sby : packet RAM as macros ignores write data without a write
# ============================================================================
# gate: rtl/buf/lq_buf_slot.v
# The macro tiling that synthesis uses, with the macros' own models. The
# packet RAM is 64 rows of one fakeram7_256x256 tile each. The proof takes
# two rows (512 words), which covers the row select and the read mux,
# because every row is the same generate block. The whole 64 rows did not
# finish in 15 minutes.
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D LQ_ASAP7_MACROS -I @ROOT@/rtl/include --top lq_m24_ram_pair -G DEPTH=512 @ROOT@/rtl/common/macro_models/fakeram7_256x256.v @ROOT@/rtl/common/macro_models/fakeram7_2048x39.v @ROOT@/rtl/common/macro_models/fakeram7_256x32.v @ROOT@/rtl/common/macro_models/fakeram7_256x34.v @ROOT@/rtl/common/macro_models/fakeram7_128x64.v @ROOT@/rtl/common/macro_models/fakeram7_64x256.v @ROOT@/rtl/common/macro_models/fakeram7_64x21.v @ROOT@/rtl/common/macro_models/fakeram7_64x25.v @ROOT@/rtl/common/macro_models/fakeram7_64x28.v @ROOT@/rtl/common/lq_ram_macro_tile.v @ROOT@/rtl/common/lq_ram_1p.v @ROOT@/dv/mutants/equiv/M24_ram.sv
prep -top lq_m24_ram_pair
