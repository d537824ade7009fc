// ============================================================================
// rtl_only.vlt : coverage of the RTL alone
// ============================================================================
`verilator_config

// Testbench, checkers and reference model
coverage_off -file "dv/*"
