# gate: rtl/gate/lq_gate_rem.v
[gold]
read_verilog -I @ROOT@/rtl/include @ROOT@/rtl/gate/lq_gate_rem.v
prep -top lq_gate_rem
opt_clean -purge

[gate]
read_verilog -I @ROOT@/rtl/include @GATE@/lq_gate_rem.v
prep -top lq_gate_rem
opt_clean -purge

[strategy sat]
use sat
depth 5
