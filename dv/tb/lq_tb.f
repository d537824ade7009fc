+incdir+dv/tb
dv/tb/lq_gmii_if.sv
dv/tb/lq_xgmii_if.sv
dv/tb/lq_axil_if.sv
dv/tb/lq_axis_if.sv
dv/tb/lq_tb_pkg.sv
dv/tb/lq_clock_gen.sv
dv/tb/lq_watchdog.sv
dv/model/lq_dpi_crc.c
dv/model/lq_dpi_pcap.c
dv/model/lq_dpi_regs.c
