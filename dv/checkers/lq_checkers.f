// ============================================================================
// lq_checkers.f : every bound checker of the design
// ============================================================================
dv/checkers/lq_common_async_fifo_chk.sv
dv/checkers/lq_common_ram_1p_chk.sv
dv/checkers/lq_common_ram_1r1w_chk.sv
dv/checkers/lq_common_sync_toggle_chk.sv
dv/checkers/lq_mac_chk.sv
dv/checkers/lq_parse_chk.sv
dv/checkers/lq_fwd_chk.sv
dv/checkers/lq_psfp_chk.sv
dv/checkers/lq_psfp_meter_chk.sv
dv/checkers/lq_psfp_sgate_chk.sv
dv/checkers/lq_buf_chk.sv
dv/checkers/lq_oq_chk.sv
dv/checkers/lq_time_chk.sv
dv/checkers/lq_gate_chk.sv
dv/checkers/lq_tsel_chk.sv
dv/checkers/lq_egr_chk.sv
dv/checkers/lq_release_chk.sv
dv/checkers/lq_csr_chk.sv
dv/checkers/lq_cal_mirror_chk.sv
