// ============================================================================
// lq_time_tsf.v : receive and transmit PTP stamp FIFOs of one port
// ============================================================================

module lq_time_tsf (
    input wire clk,
    input wire rst_n,

    // receive records, already stamped
    input wire        rx_push,
    input wire [ 3:0] rx_msg,
    input wire [15:0] rx_seq,
    input wire [31:0] rx_sec,
    input wire [29:0] rx_ns,

    // transmit frames in hand-off order and their SFD stamps
    input wire        tx_up,
    input wire        tx_frame,
    input wire        tx_ptp,
    input wire [19:0] tx_info,
    input wire        tx_stamp_valid,
    input wire [31:0] tx_sec,
    input wire [29:0] tx_ns,

    // register side
    input  wire        rx_pop,
    input  wire        tx_pop,
    output wire        rx_head_valid,
    output wire [81:0] rx_head,
    output wire        tx_head_valid,
    output wire [81:0] tx_head,
    output wire        ptp_evt
);

  localparam integer ENTRY_W = 82;
  localparam integer PEND_W = 21;
  localparam integer TIME_W = 62;

  /* verilator lint_off PINCONNECTEMPTY */
  // Full flags and levels are not used: a push into a full FIFO is dropped

  // ==========================================================================
  // Receive FIFO
  // ==========================================================================
  wire rx_stored;

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(ENTRY_W),
      .CNT_W(4)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push      (rx_push),
      .push_data ({rx_msg, rx_seq, rx_sec, rx_ns}),
      .pop       (rx_pop),
      .head_valid(rx_head_valid),
      .head_data (rx_head),
      .pushed    (rx_stored),
      .full      (),
      .count     ()
  );

  // ==========================================================================
  // Transmit pairing
  // ==========================================================================
  // A frame is handed over when its last word goes to the MAC, so its SFD
  // stamp can come first. Frames and stamps wait in two FIFOs and leave in
  // pairs. Both are emptied while the transmit side is down, because a frame
  // cut by a transmit reset may have sent its SFD without being handed over.
  wire              pend_valid;
  wire [PEND_W-1:0] pend_head;
  wire              stamp_valid;
  wire [TIME_W-1:0] stamp_head;
  wire              tx_clear = ~tx_up;
  wire              pair = pend_valid & stamp_valid & tx_up;

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(PEND_W),
      .CNT_W(4)
  ) u_pend_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (tx_clear),
      .push      (tx_frame),
      .push_data ({tx_ptp, tx_info}),
      .pop       (pair),
      .head_valid(pend_valid),
      .head_data (pend_head),
      .pushed    (),
      .full      (),
      .count     ()
  );

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(TIME_W),
      .CNT_W(4)
  ) u_stamp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (tx_clear),
      .push      (tx_stamp_valid),
      .push_data ({tx_sec, tx_ns}),
      .pop       (pair),
      .head_valid(stamp_valid),
      .head_data (stamp_head),
      .pushed    (),
      .full      (),
      .count     ()
  );

  wire tx_push = pair & pend_head[20];
  wire tx_stored;

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(ENTRY_W),
      .CNT_W(4)
  ) u_tx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .clear     (1'b0),
      .push      (tx_push),
      .push_data ({pend_head[19:0], stamp_head}),
      .pop       (tx_pop),
      .head_valid(tx_head_valid),
      .head_data (tx_head),
      .pushed    (tx_stored),
      .full      (),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ptp_evt = rx_stored | tx_stored;

endmodule
