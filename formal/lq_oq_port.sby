# ============================================================================
# lq_oq_port.sby : proofs of the queue lists of one port
# ============================================================================
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 8
cover: mode cover
cover: depth 30

[engines]
bmc: abc bmc3
cover: smtbmc yices

[script]
read_verilog -formal -I. lq_oq_port_formal.v
read_verilog -I. lq_oq_port.v lq_oq_free.v lq_ram_1p.v
hierarchy -top lq_oq_port_formal
proc
flatten
cd lq_oq_port_formal
connect -set alloc_ok dut.alloc_ok
connect -set free_count dut.free_count
connect -set out_valid dut.out_valid_q
connect -set pop_valid dut.pop_valid_q
connect -set pend_valid dut.pend_valid_q
connect -set stack_count dut.stack_count_q
connect -set res_drop dut.res_take
cd ..
prep -top lq_oq_port_formal
check -assert

# A variable part-select becomes a shift whose out-of-range bits are
# undefined. They become free values each cycle, which only adds behaviour.
techmap t:$shiftx
setundef -anyseq

[files]
lq_oq_port_formal.v
../rtl/oq/lq_oq_port.v
../rtl/oq/lq_oq_free.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh
