// ============================================================================
// tb_lq_top_probe.f : top-level testbench with the stage timestamp probe
// ============================================================================
-f dv/top/tb_lq_top.f
dv/top/lq_lat_probe.sv
