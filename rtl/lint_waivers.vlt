// ============================================================================
// lint_waivers.vlt : Verilator lint waivers, each with its reason
// ============================================================================
`verilator_config

// A synchronized port or core reset drives its own domain's asynchronous
// resets and is also sampled, through a synchronizer, by the other domain of
// every crossing, which clears its side of the crossing synchronously.
lint_off -rule SYNCASYNCNET -file "*rtl/common/lq_rst_sync.v"
