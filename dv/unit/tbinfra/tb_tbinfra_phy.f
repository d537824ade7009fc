-f dv/tb/lq_tb.f
dv/unit/tbinfra/tb_clock_check.sv
dv/unit/tbinfra/tb_gmii_loop.sv
dv/unit/tbinfra/tb_xgmii_loop.sv
dv/unit/tbinfra/tb_tbinfra_phy.sv
