// ============================================================================
// lq_mac_tx_core.v : transmit stream into the tx crossing
// ============================================================================

module lq_mac_tx_core #(
    parameter integer FIFO_W = 71
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              core_ready,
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
    // a frame ended on the wire
    input  wire              frame_done,
    // counter event
    output reg               event_valid,
    input  wire              event_ready,
    output reg  [      11:0] event_len,
    output reg               event_broadcast,
    output reg               event_multicast,
    output reg               event_abort
);

  `include "lq_defs.vh"

  localparam integer FIELD_SOF = 64;
  localparam integer FIELD_EOF = 65;
  localparam integer FIELD_NBYTES = 66;
  localparam integer FIELD_HOLD = 70;

  localparam integer SENT_DEPTH = 8;
  localparam integer SENT_PTR_W = 3;
  localparam integer SENT_W = 14;

  reg                   pass_q;
  reg                   abort_pend_q;
  reg                   end_word_pend_q;
  reg  [          11:0] len_q;
  reg                   bcast_q;
  reg                   mcast_q;

  wire                  event_free = !event_valid || event_ready;
  wire                  word_bcast = &tx_data[47:0];
  wire                  word_mcast = tx_data[0] && !word_bcast;

  // ==========================================================================
  // Frames in the crossing
  // ==========================================================================
  // A frame is counted once the tx side reports its end on the wire. Frames
  // still in the crossing when tx_up falls never get there and are counted
  // as aborts.
  reg  [    SENT_W-1:0] sent_q                                                   [0:SENT_DEPTH-1];
  reg  [SENT_PTR_W-1:0] sent_wr_q;
  reg  [SENT_PTR_W-1:0] sent_rd_q;
  reg  [  SENT_PTR_W:0] sent_count_q;
  reg  [  SENT_PTR_W:0] sent_done_q;
  reg                   flush_q;
  wire [    SENT_W-1:0] sent_head = sent_q[sent_rd_q];
  wire                  sent_full = (sent_count_q == SENT_DEPTH[SENT_PTR_W:0]);
  wire                  sent_empty = (sent_count_q == {(SENT_PTR_W + 1) {1'b0}});
  wire                  done_take = frame_done && (sent_done_q != sent_count_q);

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // lq_egr sees the port as up only while the tx domain is up and transmit
  // is enabled, and it discards the rest of its frame by itself once that
  // view falls. The core therefore ends the frame in progress at that
  // moment and waits for no further word of it. With the tx domain still up,
  // the cut frame gets an abort word, so the tx side ends it with an error
  // instead of taking the next frame's words as the rest of it.
  wire                  port_up = tx_up && tx_enable && !flush_q;
  wire                  cut_now = pass_q && !port_up;
  wire                  abort_now = cut_now || abort_pend_q;
  wire                  end_word_now = (cut_now && tx_up) || end_word_pend_q;
  wire                  end_word_write = end_word_now && tx_up && !fifo_wr_full;

  // No word is taken before init done, while the counters are being swept
  assign tx_ready = core_ready && !abort_pend_q && !end_word_pend_q && !sent_full && !(flush_q && tx_up) &&
                    (!port_up || !fifo_wr_full);

  wire fire = tx_valid && tx_ready;
  wire start_pass = fire && !pass_q && tx_sof && port_up;
  wire mid_pass = fire && pass_q && port_up;
  wire end_pass = (start_pass || mid_pass) && tx_eof;

  assign fifo_wr_en = start_pass || mid_pass || end_word_write;
  assign fifo_wr_data[LQ_WORD_W-1:0] = end_word_write ? {LQ_WORD_W{1'b0}} : tx_data;
  assign fifo_wr_data[FIELD_SOF] = !end_word_write && tx_sof;
  assign fifo_wr_data[FIELD_EOF] = end_word_write || tx_eof;
  assign fifo_wr_data[FIELD_NBYTES+:LQ_NBYTES_W] = end_word_write ? {LQ_NBYTES_W{1'b0}} : tx_nbytes;
  assign fifo_wr_data[FIELD_HOLD] = !end_word_write && tx_hold && tx_sof;

  wire [11:0] end_len = (start_pass ? 12'd0 : len_q) + {8'd0, tx_nbytes};
  wire end_bcast = start_pass ? word_bcast : bcast_q;
  wire end_mcast = start_pass ? word_mcast : mcast_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q          <= 1'b0;
      abort_pend_q    <= 1'b0;
      end_word_pend_q <= 1'b0;
      len_q           <= 12'd0;
      bcast_q         <= 1'b0;
      mcast_q         <= 1'b0;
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
        abort_pend_q <= !event_free;
      end

      // the abort word waits for room, and a tx reset makes it needless
      end_word_pend_q <= end_word_now && tx_up && fifo_wr_full;
    end
  end

  // ==========================================================================
  // Counter event
  // ==========================================================================
  // Order of the sources: the cut frame, frames ended on the wire, then
  // frames flushed after a tx reset.
  wire end_abort = abort_now && event_free;
  wire end_done = !end_abort && event_free && (sent_done_q != {(SENT_PTR_W + 1) {1'b0}});
  wire end_flush = !end_abort && event_free && flush_q && !sent_empty &&
                   (sent_done_q == {(SENT_PTR_W + 1) {1'b0}});
  wire sent_pop = end_done || end_flush;

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_wr_q    <= {SENT_PTR_W{1'b0}};
      sent_rd_q    <= {SENT_PTR_W{1'b0}};
      sent_count_q <= {(SENT_PTR_W + 1) {1'b0}};
      sent_done_q  <= {(SENT_PTR_W + 1) {1'b0}};
      flush_q      <= 1'b0;
      for (entry = 0; entry < SENT_DEPTH; entry = entry + 1) begin
        sent_q[entry] <= {SENT_W{1'b0}};
      end
    end else begin
      if (end_pass) begin
        sent_q[sent_wr_q] <= {end_mcast, end_bcast, end_len};
        sent_wr_q         <= sent_wr_q + 1'b1;
      end
      if (sent_pop) begin
        sent_rd_q <= sent_rd_q + 1'b1;
      end
      sent_count_q <= sent_count_q + {{SENT_PTR_W{1'b0}}, end_pass} -
                      {{SENT_PTR_W{1'b0}}, sent_pop};
      sent_done_q <= sent_done_q + {{SENT_PTR_W{1'b0}}, done_take} - {{SENT_PTR_W{1'b0}}, end_done};

      // flushing starts with the tx reset and ends with the last frame
      if (!tx_up) begin
        flush_q <= 1'b1;
      end else if (sent_empty || ((sent_count_q == 1) && sent_pop)) begin
        flush_q <= 1'b0;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid <= 1'b0;
      event_len <= 12'd0;
      event_broadcast <= 1'b0;
      event_multicast <= 1'b0;
      event_abort <= 1'b0;
    end else begin
      // held until the counters take it
      if (end_abort || sent_pop) begin
        event_valid <= 1'b1;
        event_abort <= !end_done;
        event_len <= end_abort ? len_q : sent_head[11:0];
        event_broadcast <= end_done && sent_head[12];
        event_multicast <= end_done && sent_head[13];
      end else if (event_ready) begin
        event_valid <= 1'b0;
      end
    end
  end

endmodule
