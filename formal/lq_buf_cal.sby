# ============================================================================
# lq_buf_cal.sby : proofs of calendar bus ownership
# ============================================================================
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_verilog -formal -I. lq_buf_cal_formal.v
read_verilog -I. lq_buf_cal.v lq_buf_slot.v lq_ram_1p.v
hierarchy -top lq_buf_cal_formal
proc
flatten
cd lq_buf_cal_formal
connect -set pkt_en u_slot.c_pkt_en_q
connect -set pkt_we u_slot.c_pkt_we_q
connect -set link_en u_slot.c_link_en_q
connect -set link_we u_slot.c_link_we_q
connect -set ram_addr u_slot.c_pkt_addr_q
connect -set ram_wdata u_slot.c_pkt_wdata_q
connect -set link_wdata u_slot.c_link_wdata_q
connect -set ahead_slot u_cal.ahead_slot_q
cd ..
prep -top lq_buf_cal_formal
check -assert

[files]
lq_buf_cal_formal.v
../rtl/buf/lq_buf_cal.v
../rtl/buf/lq_buf_slot.v
../rtl/common/lq_ram_1p.v
../rtl/include/lq_defs.vh
../rtl/include/lq_calendar.vh

# Two ports, 64 chunks and the six-slot calendar of the harness.
