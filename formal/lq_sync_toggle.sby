# ============================================================================
# lq_sync_toggle.sby : proofs of the pulse crossing
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 100
multiclock on

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_verilog -formal lq_formal_clocks.v lq_sync_toggle_formal.v
read_verilog lq_sync_toggle.v lq_sync_bit.v lq_cdc_guard.v
hierarchy -top lq_sync_toggle_formal
proc
flatten
connect -set src_clear dut.src_clear
connect -set dst_clear dut.dst_clear
prep -top lq_sync_toggle_formal
check -assert

[files]
lq_formal_clocks.v
lq_sync_toggle_formal.v
../rtl/common/lq_sync_toggle.v
../rtl/common/lq_sync_bit.v
../rtl/common/lq_cdc_guard.v
