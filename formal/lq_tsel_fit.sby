# ============================================================================
# lq_tsel_fit.sby : proofs of the selection's gate rule
# ============================================================================
[tasks]
prove_10g
cover

[options]
prove_10g: mode prove
prove_10g: depth 5
cover: mode cover
cover: depth 16

[engines]
prove_10g: smtbmc boolector
cover: smtbmc boolector

[script]
read_verilog -formal lq_tsel_fit_formal.v
read_verilog -I. lq_tsel_port.v lq_tsel_queue.v lq_tsel_shaper.v
hierarchy -top lq_tsel_fit_formal
proc
flatten
cd lq_tsel_fit_formal
connect -set t_state dut.t_state_q
connect -set ch_class dut.ch_class_q
connect -set ch_start_rel dut.ch_start_rel_q
connect -set ch_fit_rel dut.ch_fit_rel_q
connect -set ch_occ dut.ch_occ_q
connect -set ch_late dut.ch_late_q
connect -set ch_hold dut.ch_hold_q
connect -set ch_now dut.ch_now_q
connect -set slot_ept_min dut.slot_ept_min
connect -set slot_ept_max dut.slot_ept_max
cd ..
prep -top lq_tsel_fit_formal
check -assert

[files]
lq_tsel_fit_formal.v
../rtl/tsel/lq_tsel_port.v
../rtl/tsel/lq_tsel_queue.v
../rtl/tsel/lq_tsel_shaper.v
../rtl/include/lq_defs.vh
../rtl/include/lq_regs.vh
../rtl/include/lq_calendar.vh
