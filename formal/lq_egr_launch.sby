# ============================================================================
# lq_egr_launch.sby : proofs of the egress start rule
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc boolector
cover: smtbmc boolector

[script]
read_verilog -formal -I. lq_egr_launch_formal.v
read_verilog -I. lq_egr_port.v
hierarchy -top lq_egr_launch_formal
proc
flatten
memory_map
cd lq_egr_launch_formal
connect -set next_valid dut.next_valid_q
connect -set next_start dut.next_start_q
connect -set next_hold dut.next_hold_q
connect -set next_drop dut.next_drop_q
connect -set head_valid dut.head_valid_q
connect -set head_start dut.head_start_q
connect -nounset -set head_launch_low dut.head_launch_low_q
connect -set head_launch_high dut.head_launch_high_q
connect -set head_launch_up dut.head_launch_up_q
connect -set head_hold dut.head_hold_q
connect -set head_drop dut.head_drop_q
connect -set head_started dut.head_started_q
connect -set head_take dut.head_take_s0
connect -set out_index dut.out_index_q
connect -set launch_valid dut.g_launch.launch_valid_q
connect -nounset -set launch_low0 dut.g_launch.launch_low_q[0]
connect -nounset -set launch_low1 dut.g_launch.launch_low_q[1]
connect -set launch_high0 dut.g_launch.launch_high_q[0]
connect -set launch_high1 dut.g_launch.launch_high_q[1]
connect -set launch_alt0 dut.g_launch.launch_alt_q[0]
connect -set launch_alt1 dut.g_launch.launch_alt_q[1]
connect -set launch_up dut.g_launch.launch_up_q
connect -set launch_rd dut.g_launch.launch_rd_q
connect -set launch_wr dut.g_launch.launch_wr_q
connect -set launch_gap dut.g_launch.launch_gap_q
cd ..
prep -top lq_egr_launch_formal
check -assert

[files]
lq_egr_launch_formal.v
../rtl/egr/lq_egr_port.v
../rtl/include/lq_defs.vh
