// ============================================================================
// M34_pair.sv : XGMII receive framing behind its crossing guard
// ============================================================================

// link_ready comes from the source guard of the SFD crossing, as in the
// port. The other side's hold and answer are inputs, so any clock ratio and
// any reset of the core side is covered. seq_view shows the sequence number
// only while link_ready is high, because that is the only time it is read.

module lq_m34_original (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] xgmii_rxd,
    input  wire [ 7:0] xgmii_rxc,
    input  wire [10:0] maxlen,
    input  wire        fifo_wr_full,
    input  wire        peer_hold,
    input  wire        peer_ack,
    output wire        sfd_pulse,
    output wire [ 2:0] sfd_lane,
    output wire        preamble_error,
    output wire        fifo_wr_en,
    output wire [78:0] fifo_wr_data,
    output wire [ 1:0] seq_view
);

  wire crossing_clear;
  wire link_ready = ~crossing_clear;

  lq_cdc_guard #(
      .HOLD_CYCLES(16),
      .FLAG_STAGES(2)
  ) u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_hold_in  (peer_hold),
      .peer_ack_in   (peer_ack),
      .hold_out      (),
      .ack_out       (),
      .crossing_clear(crossing_clear)
  );

  lq_mac_xgmii_rx #(
      .FIFO_W(79)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .maxlen        (maxlen),
      .link_ready    (link_ready),
      .sfd_pulse     (sfd_pulse),
      .sfd_lane      (sfd_lane),
      .preamble_error(preamble_error),
      .fifo_wr_en    (fifo_wr_en),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_full  (fifo_wr_full)
  );

  assign seq_view = link_ready ? u_rx.seq_q : 2'd0;

endmodule

module lq_m34_mutant (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] xgmii_rxd,
    input  wire [ 7:0] xgmii_rxc,
    input  wire [10:0] maxlen,
    input  wire        fifo_wr_full,
    input  wire        peer_hold,
    input  wire        peer_ack,
    output wire        sfd_pulse,
    output wire [ 2:0] sfd_lane,
    output wire        preamble_error,
    output wire        fifo_wr_en,
    output wire [78:0] fifo_wr_data,
    output wire [ 1:0] seq_view
);

  wire crossing_clear;
  wire link_ready = ~crossing_clear;

  lq_cdc_guard #(
      .HOLD_CYCLES(16),
      .FLAG_STAGES(2)
  ) u_guard (
      .clk           (clk),
      .rst_n         (rst_n),
      .peer_hold_in  (peer_hold),
      .peer_ack_in   (peer_ack),
      .hold_out      (),
      .ack_out       (),
      .crossing_clear(crossing_clear)
  );

  lq_mac_xgmii_rx_mutant #(
      .FIFO_W(79)
  ) u_rx (
      .clk           (clk),
      .rst_n         (rst_n),
      .xgmii_rxd     (xgmii_rxd),
      .xgmii_rxc     (xgmii_rxc),
      .maxlen        (maxlen),
      .link_ready    (link_ready),
      .sfd_pulse     (sfd_pulse),
      .sfd_lane      (sfd_lane),
      .preamble_error(preamble_error),
      .fifo_wr_en    (fifo_wr_en),
      .fifo_wr_data  (fifo_wr_data),
      .fifo_wr_full  (fifo_wr_full)
  );

  assign seq_view = link_ready ? u_rx.seq_q : 2'd0;

endmodule
