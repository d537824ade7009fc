// ============================================================================
// parse.f : parser and stream identification sources
// ============================================================================
rtl/parse/lq_parse_capture.v
rtl/parse/lq_parse_str.v
rtl/parse/lq_parse.v
