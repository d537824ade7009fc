// ============================================================================
// lq_rtl.f : every RTL source, common wrappers first
// ============================================================================
+incdir+rtl/include
+incdir+rtl/fwd
+incdir+rtl/buf

// ----------------------------------------------------------------------------
// Common wrappers
// ----------------------------------------------------------------------------
rtl/common/lq_sync_bit.v
rtl/common/lq_rst_sync.v
rtl/common/lq_cdc_guard.v
rtl/common/lq_sync_toggle.v
rtl/common/lq_async_fifo.v
rtl/common/lq_ram_macro_tile.v
rtl/common/lq_ram_1p.v
rtl/common/lq_ram_regfile_tile.v
rtl/common/lq_ram_1r1w.v

// ----------------------------------------------------------------------------
// lq_mac
// ----------------------------------------------------------------------------
rtl/mac/lq_mac_crc8.v
rtl/mac/lq_mac_gmii_rx.v
rtl/mac/lq_mac_gmii_tx.v
rtl/mac/lq_mac_xgmii_rx.v
rtl/mac/lq_mac_xgmii_tx.v
rtl/mac/lq_mac_rx_core.v
rtl/mac/lq_mac_tx_core.v
rtl/mac/lq_mac_rmon.v
rtl/mac/lq_mac_port.v
rtl/mac/lq_mac.v

// ----------------------------------------------------------------------------
// lq_parse
// ----------------------------------------------------------------------------
rtl/parse/lq_parse_capture.v
rtl/parse/lq_parse_str.v
rtl/parse/lq_parse.v

// ----------------------------------------------------------------------------
// lq_fwd
// ----------------------------------------------------------------------------
rtl/fwd/lq_fwd_mact_rule.v
rtl/fwd/lq_fwd_mact.v
rtl/fwd/lq_fwd.v

// ----------------------------------------------------------------------------
// lq_psfp
// ----------------------------------------------------------------------------
rtl/psfp/lq_psfp_count.v
rtl/psfp/lq_psfp_meter_calc.v
rtl/psfp/lq_psfp_meter.v
rtl/psfp/lq_psfp_sgate_walk.v
rtl/psfp/lq_psfp_sgate_engine.v
rtl/psfp/lq_psfp_sgate.v
rtl/psfp/lq_psfp.v

// ----------------------------------------------------------------------------
// lq_buf
// ----------------------------------------------------------------------------
rtl/buf/lq_buf_cal.v
rtl/buf/lq_buf_wreng.v
rtl/buf/lq_buf_rdeng.v
rtl/buf/lq_buf_free.v
rtl/buf/lq_buf_walker.v
rtl/buf/lq_buf_admit.v
rtl/buf/lq_buf_charge.v
rtl/buf/lq_buf_commit.v
rtl/buf/lq_buf_regs.v
rtl/buf/lq_buf_slot.v
rtl/buf/lq_buf.v

// ----------------------------------------------------------------------------
// lq_oq
// ----------------------------------------------------------------------------
rtl/oq/lq_oq_free.v
rtl/oq/lq_oq_port.v
rtl/oq/lq_oq_regs.v
rtl/oq/lq_oq.v

// ----------------------------------------------------------------------------
// lq_time
// ----------------------------------------------------------------------------
rtl/time/lq_time_fifo.v
rtl/time/lq_time_base.v
rtl/time/lq_time_sfd.v
rtl/time/lq_time_evt.v
rtl/time/lq_time_tsf.v
rtl/time/lq_time.v

// ----------------------------------------------------------------------------
// lq_gate
// ----------------------------------------------------------------------------
rtl/gate/lq_gate_rem.v
rtl/gate/lq_gate_win.v
rtl/gate/lq_gate_fetch.v
rtl/gate/lq_gate_regs.v
rtl/gate/lq_gate_walk.v
rtl/gate/lq_gate_port.v
rtl/gate/lq_gate_reply.v
rtl/gate/lq_gate.v

// ----------------------------------------------------------------------------
// lq_tsel
// ----------------------------------------------------------------------------
rtl/tsel/lq_tsel_queue.v
rtl/tsel/lq_tsel_shaper.v
rtl/tsel/lq_tsel_port.v
rtl/tsel/lq_tsel_regs.v
rtl/tsel/lq_tsel.v

// ----------------------------------------------------------------------------
// lq_egr
// ----------------------------------------------------------------------------
rtl/egr/lq_egr_port.v
rtl/egr/lq_egr.v

// ----------------------------------------------------------------------------
// lq_csr
// ----------------------------------------------------------------------------
rtl/csr/lq_csr_skid.v
rtl/csr/lq_csr_host_rx.v
rtl/csr/lq_csr_host_tx.v
rtl/csr/lq_csr.v

// ----------------------------------------------------------------------------
// Top level
// ----------------------------------------------------------------------------
rtl/top/lq_top.v
