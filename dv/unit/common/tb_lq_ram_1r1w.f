// ============================================================================
// tb_lq_ram_1r1w.f : sources of the 1R1W RAM unit test, flop build
// ============================================================================
rtl/common/lq_ram_regfile_tile.v
rtl/common/lq_ram_1r1w.v
dv/checkers/lq_common_ram_1r1w_chk.sv
dv/unit/common/tb_lq_ram_1r1w.sv
