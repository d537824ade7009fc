# ============================================================================
# lq_gate_win.sby : proofs of the gate windows against the segments
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12

[engines]
prove: smtbmc boolector
cover: smtbmc boolector

[script]
read_verilog -formal lq_gate_win_formal.v
read_verilog -I. lq_gate_win.v
hierarchy -top lq_gate_win_formal
proc
flatten
cd lq_gate_win_formal
connect -set grow0 dut.g_class[0].grow_q
connect -set grow1 dut.g_class[1].grow_q
cd ..
prep -top lq_gate_win_formal
check -assert

[files]
lq_gate_win_formal.v
../rtl/gate/lq_gate_win.v
../rtl/include/lq_defs.vh
