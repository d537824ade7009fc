# ============================================================================
# lq_async_fifo.sby : proofs of the dual-clock FIFO
# ============================================================================
[tasks]
prove
prove_r2
prove_r1
bmc
cover

[options]
prove: mode prove
prove_r2: mode prove
prove_r1: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 100
multiclock on

[engines]
prove: abc pdr
prove_r2: abc pdr
prove_r1: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal lq_formal_clocks.v lq_async_fifo_formal.v
read_verilog lq_async_fifo.v lq_sync_bit.v lq_cdc_guard.v
prove_r2: chparam -set HOLD_CYCLES 11 -set RATIO 2 lq_async_fifo_formal
prove_r1: chparam -set HOLD_CYCLES 7 -set RATIO 1 lq_async_fifo_formal
bmc: chparam -set HOLD_CYCLES 7 -set RATIO 1 lq_async_fifo_formal
hierarchy -top lq_async_fifo_formal
proc
flatten
connect -set wr_clear dut.wr_clear
connect -set rd_clear dut.rd_clear
prep -top lq_async_fifo_formal
check -assert

[files]
lq_formal_clocks.v
lq_async_fifo_formal.v
../rtl/common/lq_async_fifo.v
../rtl/common/lq_sync_bit.v
../rtl/common/lq_cdc_guard.v
