// ============================================================================
// lq_csr_chk.sv : register slave and host port rules
// ============================================================================

module lq_csr_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         core_ready,
    input wire         s_axil_awvalid,
    input wire         s_axil_awready,
    input wire [ 15:0] s_axil_awaddr,
    input wire         s_axil_wvalid,
    input wire         s_axil_wready,
    input wire         s_axil_bvalid,
    input wire         s_axil_bready,
    input wire [  1:0] s_axil_bresp,
    input wire         s_axil_arvalid,
    input wire         s_axil_arready,
    input wire         s_axil_rvalid,
    input wire         s_axil_rready,
    input wire [  1:0] s_axil_rresp,
    input wire [ 31:0] s_axil_rdata,
    input wire [ 10:0] rb_req,
    input wire         rb_wr,
    input wire [ 11:0] rb_addr,
    input wire [ 31:0] rb_wdata,
    input wire [ 10:0] rb_ack,
    input wire         s_axis_tvalid,
    input wire         s_axis_tready,
    input wire         s_axis_tlast,
    input wire [  7:0] s_axis_tkeep,
    input wire         rx_valid,
    input wire         rx_ready,
    input wire         rx_sof,
    input wire         rx_eof,
    input wire [  3:0] rx_nbytes,
    input wire [109:0] rx_stamp,
    input wire         tx_valid,
    input wire         tx_ready,
    input wire         m_axis_tvalid,
    input wire         m_axis_tready,
    input wire [ 63:0] m_axis_tdata,
    input wire         m_axis_tlast,
    input wire         bus_busy,
    input wire         host_mid_frame,
    input wire [ 15:0] irq_status,
    input wire [ 15:0] irq_mask,
    input wire         irq
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Responses hold until taken
  a_b_hold :
  assert property (s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(s_axil_bresp));
  a_r_hold :
  assert property (s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      {s_axil_rresp, s_axil_rdata}
  ));
  a_resp_codes :
  assert property (s_axil_bvalid |-> s_axil_bresp inside {2'b00, 2'b10});

  // One request at a time, never to the CSR window
  a_rb_onehot :
  assert property (rb_req != 0 |-> $onehot(rb_req) && !rb_req[0]);
  a_rb_single :
  assert property (rb_req != 0 |-> !$past(bus_busy) || $past(rb_ack != 0));
  a_rb_pulse :
  assert property (rb_req != 0 |=> rb_req == 0);
  a_rb_held :
  assert property (bus_busy && !(rb_ack != 0) |=> $stable({rb_wr, rb_addr, rb_wdata}) || !bus_busy);

  // Interrupt output
  a_irq_level :
  assert property (irq == $past(|(irq_status & irq_mask)));

  // Host receive stream
  a_rx_hold :
  assert property (rx_valid && !rx_ready |=> rx_valid && $stable(
      {rx_sof, rx_eof, rx_nbytes, rx_stamp}
  ));
  a_rx_nbytes :
  assert property (rx_valid |-> rx_nbytes >= 1 && rx_nbytes <= 8);
  a_rx_full_words :
  assert property (rx_valid && !rx_eof |-> rx_nbytes == 8);
  a_host_closed :
  assert property (!core_ready && !host_mid_frame |-> !s_axis_tready);
  a_tkeep_form :
  assert property (s_axis_tvalid && s_axis_tlast |-> s_axis_tkeep != 0 &&
                                 ((s_axis_tkeep + 8'd1) & s_axis_tkeep) == 0);

  // Host transmit stream
  a_m_hold :
  assert property (m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      {m_axis_tdata, m_axis_tlast}
  ));

endmodule

bind lq_csr lq_csr_chk u_lq_csr_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .core_ready    (core_ready),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_awready(s_axil_awready),
    .s_axil_awaddr (s_axil_awaddr),
    .s_axil_wvalid (s_axil_wvalid),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_arvalid(s_axil_arvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rdata  (s_axil_rdata),
    .rb_req        (rb_req),
    .rb_wr         (rb_wr),
    .rb_addr       (rb_addr),
    .rb_wdata      (rb_wdata),
    .rb_ack        (rb_ack),
    .s_axis_tvalid (s_axis_tvalid),
    .s_axis_tready (s_axis_tready),
    .s_axis_tlast  (s_axis_tlast),
    .s_axis_tkeep  (s_axis_tkeep),
    .rx_valid      (rx_valid),
    .rx_ready      (rx_ready),
    .rx_sof        (rx_sof),
    .rx_eof        (rx_eof),
    .rx_nbytes     (rx_nbytes),
    .rx_stamp      (rx_stamp),
    .tx_valid      (tx_valid),
    .tx_ready      (tx_ready),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tlast  (m_axis_tlast),
    .bus_busy      (bus_busy_q),
    .host_mid_frame(u_host_rx.in_frame_q),
    .irq_status    (irq_status_q),
    .irq_mask      (irq_mask_q),
    .irq           (irq)
);
