-f dv/tb/lq_tb.f
dv/unit/tbinfra/tb_axil_regfile.sv
dv/unit/tbinfra/tb_tbinfra_host.sv
dv/unit/tbinfra/tb_regs_ref.c
