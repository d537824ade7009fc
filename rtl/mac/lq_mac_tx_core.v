// ============================================================================
// lq_mac_tx_core.v : transmit stream into the tx crossing
// ============================================================================

module lq_mac_tx_core #(
    parameter integer FIFO_W = 71
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              tx_enable,
    input  wire              tx_up,
    // transmit stream
    input  wire              tx_valid,
    output wire              tx_ready,
    input  wire [      63:0] tx_data,
    input  wire              tx_sof,
    input  wire              tx_eof,
    input  wire [       3:0] tx_nbytes,
    input  wire              tx_hold,
    // tx FIFO write side
    output wire              fifo_wr_en,
    output wire [FIFO_W-1:0] fifo_wr_data,
    input  wire              fifo_wr_full,
    // counter event
    output reg               ev_valid,
    input  wire              ev_ready,
    output reg  [      11:0] ev_len,
    output reg               ev_bcast,
    output reg               ev_mcast,
    output reg               ev_abort
);

  `include "lq_defs.vh"

  localparam integer W_SOF = 64;
  localparam integer W_EOF = 65;
  localparam integer W_NBYTES = 66;
  localparam integer W_HOLD = 70;

  reg         pass_q;
  reg         abort_pend_q;
  reg  [11:0] len_q;
  reg         bcast_q;
  reg         mcast_q;

  wire        ev_ok = !ev_valid || ev_ready;
  wire        word_bcast = &tx_data[47:0];
  wire        word_mcast = tx_data[0] && !word_bcast;

  // Acceptance
  // lq_egr sees the port as up only while the tx domain is up and transmit
  // is enabled, and it discards the rest of its frame by itself once that
  // view falls. The core therefore ends the frame in progress at that
  // moment and waits for no further word of it.
  wire        port_up = tx_up && tx_enable;
  wire        cut_now = pass_q && !port_up;
  wire        abort_now = cut_now || abort_pend_q;
  wire        ev_word_ok = ev_ok && !abort_pend_q;

  assign tx_ready = ev_word_ok && (!port_up || !fifo_wr_full);

  wire fire = tx_valid && tx_ready;
  wire start_pass = fire && !pass_q && tx_sof && port_up;
  wire mid_pass = fire && pass_q && port_up;

  assign fifo_wr_en                          = start_pass || mid_pass;
  assign fifo_wr_data[LQ_WORD_W-1:0]         = tx_data;
  assign fifo_wr_data[W_SOF]                 = tx_sof;
  assign fifo_wr_data[W_EOF]                 = tx_eof;
  assign fifo_wr_data[W_NBYTES+:LQ_NBYTES_W] = tx_nbytes;
  assign fifo_wr_data[W_HOLD]                = tx_hold && tx_sof;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q       <= 1'b0;
      abort_pend_q <= 1'b0;
      len_q        <= 12'd0;
      bcast_q      <= 1'b0;
      mcast_q      <= 1'b0;
    end else begin
      if (cut_now) begin
        pass_q <= 1'b0;
      end else if (start_pass) begin
        pass_q  <= !tx_eof;
        len_q   <= {8'd0, tx_nbytes};
        bcast_q <= word_bcast;
        mcast_q <= word_mcast;
      end else if (mid_pass) begin
        len_q <= len_q + {8'd0, tx_nbytes};
        if (tx_eof) begin
          pass_q <= 1'b0;
        end
      end

      // an abort waits while the previous counter event is still pending
      if (abort_now) begin
        abort_pend_q <= !ev_ok;
      end
    end
  end

  // Counter event
  wire end_pass = (start_pass && tx_eof) || (mid_pass && tx_eof);
  wire end_abort = abort_now && ev_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_valid <= 1'b0;
      ev_len   <= 12'd0;
      ev_bcast <= 1'b0;
      ev_mcast <= 1'b0;
      ev_abort <= 1'b0;
    end else begin
      // held until the counters take it
      if (end_pass || end_abort) begin
        ev_valid <= 1'b1;
        ev_abort <= end_abort;
        ev_len   <= end_abort ? len_q : (start_pass ? 12'd0 : len_q) + {8'd0, tx_nbytes};
        ev_bcast <= start_pass ? word_bcast : bcast_q;
        ev_mcast <= start_pass ? word_mcast : mcast_q;
      end else if (ev_ready) begin
        ev_valid <= 1'b0;
      end
    end
  end

endmodule
