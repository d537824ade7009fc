# ============================================================================
# lq_gate_walk.sby : proofs of the gate walker's segment pieces
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -formal lq_gate_walk_formal.v lq_gate_fetch_free.v
read_verilog -I. lq_gate_walk.v
hierarchy -top lq_gate_walk_formal
proc
flatten
cd lq_gate_walk_formal
connect -set c_state dut.c_state_q
connect -set st_off dut.st_off_q
connect -set st_len dut.st_len_q
connect -set room dut.room_q
connect -set pos dut.pos_q
connect -set piece_end dut.piece_end_q
connect -set piece_lim dut.piece_lim_q
connect -set split dut.split_q
connect -set d_valid dut.d_valid_q
connect -set d_soff dut.d_soff_q
connect -set d_eoff dut.d_eoff_q
connect -set e_valid dut.e_valid_q
connect -set e_start dut.e_start_q
connect -set e_end dut.e_end_q
connect -set gen dut.gen_q
connect -set head_valid dut.fb_any
connect -set head_gen dut.fb_gen
connect -set head_last dut.fb_last
connect -set head_ivl dut.fb_ivl
cd ..
prep -top lq_gate_walk_formal
check -assert

[files]
lq_gate_walk_formal.v
lq_gate_fetch_free.v
../rtl/gate/lq_gate_walk.v
../rtl/include/lq_defs.vh
