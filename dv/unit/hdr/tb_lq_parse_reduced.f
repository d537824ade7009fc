// ============================================================================
// tb_lq_parse_reduced.f : parser unit test, build without stream tables
// ============================================================================
+incdir+rtl/include
+define+LQ_TB_REDUCED
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/parse/lq_parse_capture.v
rtl/parse/lq_parse_str.v
rtl/parse/lq_parse.v
dv/checkers/lq_parse_chk.sv
dv/unit/hdr/tb_lq_parse.sv
