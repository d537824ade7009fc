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

  // ==========================================================================
  // Receive FIFO
  // ==========================================================================
  /* verilator lint_off PINCONNECTEMPTY */
  // Full flags and levels are not used: a push into a full FIFO is dropped
  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(ENTRY_W),
      .CNT_W(4)
  ) u_rx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (rx_push),
      .push_data ({rx_msg, rx_seq, rx_sec, rx_ns}),
      .pop       (rx_pop),
      .head_valid(rx_head_valid),
      .head_data (rx_head),
      .full      (),
      .count     ()
  );

  // ==========================================================================
  // Transmit pairing
  // ==========================================================================
  // Every frame handed to the MAC waits here for its SFD stamp, PTP or not,
  // so stamps pair with frames by order alone.
  wire              pend_valid;
  wire [PEND_W-1:0] pend_head;

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(PEND_W),
      .CNT_W(4)
  ) u_pend_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (tx_frame),
      .push_data ({tx_ptp, tx_info}),
      .pop       (tx_stamp_valid),
      .head_valid(pend_valid),
      .head_data (pend_head),
      .full      (),
      .count     ()
  );

  wire tx_push = tx_stamp_valid & pend_valid & pend_head[20];

  lq_time_fifo #(
      .DEPTH(8),
      .WIDTH(ENTRY_W),
      .CNT_W(4)
  ) u_tx_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (tx_push),
      .push_data ({pend_head[19:0], tx_sec, tx_ns}),
      .pop       (tx_pop),
      .head_valid(tx_head_valid),
      .head_data (tx_head),
      .full      (),
      .count     ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ptp_evt = rx_push | tx_push;

endmodule
