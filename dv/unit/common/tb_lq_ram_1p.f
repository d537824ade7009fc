// ============================================================================
// tb_lq_ram_1p.f : sources of the RAM unit test, flop build
// ============================================================================
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
dv/checkers/lq_common_ram_1p_chk.sv
dv/unit/common/tb_lq_ram_1p.sv
