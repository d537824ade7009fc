// ============================================================================
// lq_mac_rx_core.v : receive stream, stamp pairing and frame gating
// ============================================================================

module lq_mac_rx_core #(
    parameter integer FIFO_W = 79
) (
    input  wire              clk,
    input  wire              rst_n,
    input  wire              core_ready,
    input  wire              rx_enable,
    input  wire              rx_up,
    input  wire              start_pulse,
    // rx FIFO read side
    input  wire              fifo_rd_valid,
    input  wire [FIFO_W-1:0] fifo_rd_data,
    output wire              fifo_rd_ready,
    output reg               fifo_keep,
    // stamps from the time base
    input  wire              stamp_in_valid,
    input  wire [     109:0] stamp_in,
    // receive stream
    output reg               rx_valid,
    input  wire              rx_ready,
    output reg  [      63:0] rx_data,
    output reg               rx_sof,
    output reg               rx_eof,
    output reg  [       3:0] rx_nbytes,
    output reg  [       2:0] rx_status,
    output reg  [     109:0] rx_stamp,
    // counter event at every end word sent
    output reg               event_valid,
    input  wire              event_ready,
    output reg  [       2:0] event_status,
    output reg  [      11:0] event_len,
    output reg               event_broadcast,
    output reg               event_multicast,
    output reg  [       3:0] event_lost,
    output reg               event_nostamp,
    output reg               overflow
);

  `include "lq_defs.vh"

  localparam integer FIELD_SOF = 64;
  localparam integer FIELD_EOF = 65;
  localparam integer FIELD_NBYTES = 66;
  localparam integer FIELD_STATUS = 70;
  localparam integer FIELD_SEQ = 73;
  localparam integer FIELD_LOST = 75;
  localparam integer SEQ_W = 2;
  localparam integer LOST_W = 4;

  // A frame's first words are held until its fourth word shows that it is
  // no runt of 32 bytes or fewer, which is then dropped here.
  localparam integer HOLD_DEPTH = 3;
  localparam integer HOLD_W = 2;

  localparam integer STAMP_DEPTH = 4;
  localparam integer STAMP_PTR_W = 2;
  localparam integer WAIT_W = 5;
  localparam [WAIT_W-1:0] STAMP_WAIT = 5'd16;

  // ==========================================================================
  // Stamp queue
  // ==========================================================================
  // Stamps are numbered in arrival order, as the MAC numbers its SFDs. Both
  // counts restart when the frames of a receive reset have been ended.
  reg cut_finish;
  reg [LQ_STAMP_W-1:0] queued_stamp_q[0:STAMP_DEPTH-1];
  reg [SEQ_W-1:0] queued_seq_q[0:STAMP_DEPTH-1];
  reg [STAMP_PTR_W-1:0] stamp_wr_q;
  reg [STAMP_PTR_W-1:0] stamp_rd_q;
  reg [STAMP_PTR_W:0] stamp_count_q;
  reg [SEQ_W-1:0] stamp_seq_q;
  wire stamp_empty = (stamp_count_q == 3'd0);
  wire stamp_full = (stamp_count_q == STAMP_DEPTH[STAMP_PTR_W:0]);
  wire stamp_push = stamp_in_valid && rx_up && !stamp_full;
  reg stamp_pop;
  wire [LQ_STAMP_W-1:0] queue_head_stamp = queued_stamp_q[stamp_rd_q];
  wire [SEQ_W-1:0] queue_head_seq = queued_seq_q[stamp_rd_q];

  integer entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_wr_q    <= {STAMP_PTR_W{1'b0}};
      stamp_rd_q    <= {STAMP_PTR_W{1'b0}};
      stamp_count_q <= {(STAMP_PTR_W + 1) {1'b0}};
      stamp_seq_q   <= {SEQ_W{1'b0}};
      for (entry = 0; entry < STAMP_DEPTH; entry = entry + 1) begin
        queued_stamp_q[entry] <= {LQ_STAMP_W{1'b0}};
        queued_seq_q[entry]   <= {SEQ_W{1'b0}};
      end
    end else if (cut_finish) begin
      stamp_wr_q    <= {STAMP_PTR_W{1'b0}};
      stamp_rd_q    <= {STAMP_PTR_W{1'b0}};
      stamp_count_q <= {(STAMP_PTR_W + 1) {1'b0}};
      stamp_seq_q   <= {SEQ_W{1'b0}};
    end else begin
      if (stamp_in_valid) begin
        stamp_seq_q <= stamp_seq_q + 1'b1;
      end
      if (stamp_push) begin
        queued_stamp_q[stamp_wr_q] <= stamp_in;
        queued_seq_q[stamp_wr_q]   <= stamp_seq_q;
        stamp_wr_q                 <= stamp_wr_q + 1'b1;
      end
      if (stamp_pop) begin
        stamp_rd_q <= stamp_rd_q + 1'b1;
      end
      case ({
        stamp_push, stamp_pop
      })
        2'b10:   stamp_count_q <= stamp_count_q + 1'b1;
        2'b01:   stamp_count_q <= stamp_count_q - 1'b1;
        default: stamp_count_q <= stamp_count_q;
      endcase
    end
  end

  // ==========================================================================
  // Head word
  // ==========================================================================
  wire [LQ_WORD_W-1:0] head_data = fifo_rd_data[63:0];
  wire head_sof = fifo_rd_data[FIELD_SOF];
  wire head_eof = fifo_rd_data[FIELD_EOF];
  wire [LQ_NBYTES_W-1:0] head_nbytes = fifo_rd_data[FIELD_NBYTES+:LQ_NBYTES_W];
  wire [LQ_RXST_W-1:0] head_status = fifo_rd_data[FIELD_STATUS+:LQ_RXST_W];
  wire [SEQ_W-1:0] head_seq = fifo_rd_data[FIELD_SEQ+:SEQ_W];
  wire [LOST_W-1:0] head_lost = fifo_rd_data[FIELD_LOST+:LOST_W];
  wire head_bcast = &head_data[47:0];
  wire head_mcast = head_data[0] && !head_bcast;

  // ==========================================================================
  // Receive reset
  // ==========================================================================
  // When the rx domain goes down, the FIFO keeps the words written before the
  // reset and the core takes them as usual. Once they are taken and every
  // late frame start has arrived, the frame in progress is ended with ABORT
  // and the FIFO may clear. Every frame start of the MAC arrives here once,
  // also across the reset, ahead of the frame's first word. A start whose
  // first word was never read belongs to a frame lost in the reset, and each
  // such frame is ended here as a one-word frame of status ABORT. The FIFO
  // holds at most 16 frames, so the counts never wrap.
  localparam integer OWED_W = 5;
  localparam integer CUT_W = 3;
  localparam [CUT_W-1:0] CUT_SETTLE = 3'd6;

  reg rx_up_last_q;
  reg cut_q;
  reg [CUT_W-1:0] cut_wait_q;
  reg [OWED_W-1:0] unread_q;
  reg [OWED_W-1:0] abort_owed_q;
  wire cut_drained = cut_q && (cut_wait_q == CUT_SETTLE) && !fifo_rd_valid;

  // The keep is registered because the FIFO's valid depends on it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_up_last_q <= 1'b0;
      cut_q        <= 1'b0;
      cut_wait_q   <= {CUT_W{1'b0}};
      fifo_keep    <= 1'b1;
    end else begin
      rx_up_last_q <= rx_up;
      fifo_keep    <= !cut_finish;
      if (cut_finish) begin
        cut_q <= 1'b0;
      end else if (rx_up_last_q && !rx_up) begin
        cut_q <= 1'b1;
      end
      if (!cut_q) begin
        cut_wait_q <= {CUT_W{1'b0}};
      end else if (cut_wait_q != CUT_SETTLE) begin
        cut_wait_q <= cut_wait_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Frame gating
  // ==========================================================================
  reg pass_q;
  reg drop_q;
  reg [WAIT_W-1:0] wait_q;
  reg [11:0] len_q;
  reg bcast_q;
  reg mcast_q;
  reg nostamp_q;

  // held first words
  reg collect_q;
  reg release_q;
  reg [HOLD_W-1:0] hold_count_q;
  reg [HOLD_W-1:0] release_index_q;
  reg [LQ_WORD_W-1:0] hold_data_q[0:HOLD_DEPTH-1];
  reg [LQ_STAMP_W-1:0] hold_stamp_q;
  reg hold_stamped_q;

  wire out_free = !rx_valid || rx_ready;
  wire stamp_match = !stamp_empty && (queue_head_seq == head_seq);
  wire stamp_stale = !stamp_empty && (queue_head_seq != head_seq);
  wire stamp_gaveup = stamp_empty && (wait_q == STAMP_WAIT);
  wire accept_frame = core_ready && rx_enable;
  wire head_runt = head_eof && (head_status == LQ_RXST_RUNT);
  wire release_first = (release_index_q == {HOLD_W{1'b0}});
  wire release_last = (release_index_q == hold_count_q - 1'b1);

  // The event register holds one event until the counters take it. A
  // second end word waits while it is still full.
  wire event_free = !event_valid || event_ready;

  reg pop;
  reg emit;
  reg emit_held;
  reg emit_abort;
  reg emit_lost;
  reg abandon;
  reg start_pass;
  reg start_drop;
  reg start_collect;
  reg collect_word;
  reg collect_done;
  reg collect_clear;
  reg drop_runt;
  reg release_clear;

  always @(*) begin
    pop           = 1'b0;
    emit          = 1'b0;
    emit_held     = 1'b0;
    emit_abort    = 1'b0;
    emit_lost     = 1'b0;
    abandon       = 1'b0;
    start_pass    = 1'b0;
    start_drop    = 1'b0;
    start_collect = 1'b0;
    collect_word  = 1'b0;
    collect_done  = 1'b0;
    collect_clear = 1'b0;
    drop_runt     = 1'b0;
    release_clear = 1'b0;
    stamp_pop     = 1'b0;
    cut_finish    = 1'b0;
    if (cut_drained && (pass_q || (release_q && !release_first))) begin
      // rx reset in mid-frame
      emit_abort = out_free && event_free;
      cut_finish = emit_abort;
    end else if (cut_drained) begin
      // a frame of which nothing has left yet is owed as a lost frame
      collect_clear = collect_q;
      release_clear = release_q;
      abandon       = collect_q || release_q;
      cut_finish    = 1'b1;
    end else if (release_q) begin
      emit_held = out_free;
    end else if (collect_q) begin
      if (fifo_rd_valid) begin
        if (head_sof) begin
          collect_clear = 1'b1;
        end else if (head_runt) begin
          drop_runt = event_free;
          pop       = event_free;
        end else if (head_eof || (hold_count_q == HOLD_DEPTH[HOLD_W-1:0])) begin
          collect_done = 1'b1;
        end else begin
          collect_word = 1'b1;
          pop          = 1'b1;
        end
      end
    end else if ((abort_owed_q != {OWED_W{1'b0}}) && !pass_q) begin
      emit_lost = out_free && event_free;
      pop       = fifo_rd_valid && !head_sof;
    end else if (fifo_rd_valid) begin
      if (pass_q) begin
        if (head_sof) begin
          emit_abort = out_free && event_free;
        end else begin
          emit = out_free && (event_free || !head_eof);
          pop  = emit;
        end
      end else if (drop_q) begin
        pop = !head_sof;
      end else if (!head_sof) begin
        pop = 1'b1;
      end else if (stamp_stale) begin
        stamp_pop = 1'b1;
      end else if (stamp_match || stamp_gaveup) begin
        if (!accept_frame) begin
          pop        = 1'b1;
          start_drop = 1'b1;
          stamp_pop  = stamp_match;
        end else if (head_runt) begin
          drop_runt = event_free;
          pop       = event_free;
          stamp_pop = event_free && stamp_match;
        end else if (head_eof) begin
          emit       = out_free && event_free;
          pop        = emit;
          start_pass = emit;
          stamp_pop  = emit && stamp_match;
        end else begin
          start_collect = 1'b1;
          pop           = 1'b1;
          stamp_pop     = stamp_match;
        end
      end
    end
  end

  assign fifo_rd_ready = pop;

  // held word to release, a mux over the three entries
  reg [LQ_WORD_W-1:0] release_data;
  always @(*) begin
    case (release_index_q)
      2'd1:    release_data = hold_data_q[1];
      2'd2:    release_data = hold_data_q[2];
      default: release_data = hold_data_q[0];
    endcase
  end

  // bytes of the held words
  wire [11:0] hold_len = {7'd0, hold_count_q, 3'd0};

  integer hold_index;

  always @(posedge clk) begin
    if (start_collect) begin
      hold_data_q[0] <= head_data;
      hold_stamp_q   <= queue_head_stamp;
      hold_stamped_q <= stamp_match;
    end else if (collect_word) begin
      for (hold_index = 1; hold_index < HOLD_DEPTH; hold_index = hold_index + 1) begin
        if (hold_count_q == hold_index[HOLD_W-1:0]) begin
          hold_data_q[hold_index] <= head_data;
        end
      end
    end
  end

  // Unread starts and owed aborts
  wire [OWED_W-1:0] start_one = {{(OWED_W - 1) {1'b0}}, start_pulse};
  wire [OWED_W-1:0] unread_now = unread_q + start_one;
  wire [OWED_W-1:0] owed_add = (abandon ? {{(OWED_W - 1) {1'b0}}, 1'b1} : {OWED_W{1'b0}}) +
                               ((cut_finish && accept_frame) ? unread_now : {OWED_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unread_q     <= {OWED_W{1'b0}};
      abort_owed_q <= {OWED_W{1'b0}};
    end else begin
      if (cut_finish) begin
        unread_q <= {OWED_W{1'b0}};
      end else begin
        unread_q <= unread_now - {{(OWED_W - 1) {1'b0}}, (pop && head_sof)};
      end
      abort_owed_q <= abort_owed_q + owed_add - {{(OWED_W - 1) {1'b0}}, emit_lost};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_q          <= 1'b0;
      drop_q          <= 1'b0;
      wait_q          <= {WAIT_W{1'b0}};
      len_q           <= 12'd0;
      bcast_q         <= 1'b0;
      mcast_q         <= 1'b0;
      nostamp_q       <= 1'b0;
      collect_q       <= 1'b0;
      release_q       <= 1'b0;
      hold_count_q    <= {HOLD_W{1'b0}};
      release_index_q <= {HOLD_W{1'b0}};
    end else begin
      // stamp wait
      if (fifo_rd_valid && head_sof && !pass_q && !drop_q && !collect_q && !release_q &&
          stamp_empty && (wait_q != STAMP_WAIT)) begin
        wait_q <= wait_q + 1'b1;
      end else if (pop && head_sof) begin
        wait_q <= {WAIT_W{1'b0}};
      end

      // first words held
      if (start_collect) begin
        collect_q    <= 1'b1;
        hold_count_q <= {{(HOLD_W - 1) {1'b0}}, 1'b1};
      end else if (collect_word) begin
        hold_count_q <= hold_count_q + 1'b1;
      end else if (collect_done) begin
        collect_q       <= 1'b0;
        release_q       <= 1'b1;
        release_index_q <= {HOLD_W{1'b0}};
      end else if (collect_clear || (collect_q && drop_runt)) begin
        collect_q <= 1'b0;
      end

      if (release_clear || (release_q && emit_abort)) begin
        release_q <= 1'b0;
      end else if (emit_held) begin
        release_index_q <= release_index_q + 1'b1;
        if (release_last) begin
          release_q <= 1'b0;
        end
      end

      if (start_pass) begin
        pass_q    <= !head_eof;
        len_q     <= {8'd0, head_nbytes};
        bcast_q   <= head_bcast;
        mcast_q   <= head_mcast;
        nostamp_q <= !stamp_match;
      end else if (emit_held && release_first) begin
        pass_q    <= release_last;
        len_q     <= 12'd8;
        bcast_q   <= &release_data[47:0];
        mcast_q   <= release_data[0] && !(&release_data[47:0]);
        nostamp_q <= !hold_stamped_q;
      end else if (emit_held) begin
        len_q <= len_q + 12'd8;
        if (release_last) begin
          pass_q <= 1'b1;
        end
      end else if (emit) begin
        len_q <= len_q + {8'd0, head_nbytes};
        if (head_eof) begin
          pass_q <= 1'b0;
        end
      end else if (emit_abort) begin
        pass_q <= 1'b0;
      end

      if (start_drop) begin
        drop_q <= !head_eof;
      end else if (drop_q && (cut_finish || (fifo_rd_valid && head_sof))) begin
        drop_q <= 1'b0;
      end else if (pop && head_eof) begin
        drop_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Output word
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_valid  <= 1'b0;
      rx_data   <= {LQ_WORD_W{1'b0}};
      rx_sof    <= 1'b0;
      rx_eof    <= 1'b0;
      rx_nbytes <= {LQ_NBYTES_W{1'b0}};
      rx_status <= {LQ_RXST_W{1'b0}};
      rx_stamp  <= {LQ_STAMP_W{1'b0}};
    end else if (emit_held) begin
      rx_valid  <= 1'b1;
      rx_data   <= release_data;
      rx_sof    <= release_first;
      rx_eof    <= 1'b0;
      rx_nbytes <= 4'd8;
      rx_status <= LQ_RXST_OK;
      rx_stamp  <= (release_first && hold_stamped_q) ? hold_stamp_q : {LQ_STAMP_W{1'b0}};
    end else if (emit) begin
      rx_valid  <= 1'b1;
      rx_data   <= head_data;
      rx_sof    <= start_pass;
      rx_eof    <= head_eof;
      rx_nbytes <= head_nbytes;
      rx_status <= head_eof ? head_status : LQ_RXST_OK;
      rx_stamp  <= (start_pass && stamp_match) ? queue_head_stamp : {LQ_STAMP_W{1'b0}};
    end else if (emit_abort || emit_lost) begin
      rx_valid  <= 1'b1;
      rx_data   <= {LQ_WORD_W{1'b0}};
      rx_sof    <= emit_lost;
      rx_eof    <= 1'b1;
      rx_nbytes <= 4'd1;
      rx_status <= LQ_RXST_ABORT;
      rx_stamp  <= {LQ_STAMP_W{1'b0}};
    end else if (rx_ready) begin
      rx_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Counter event and overflow cause
  // ==========================================================================
  wire emit_end = emit && head_eof;
  // a runt dropped here, counted with the length it had
  wire [11:0] runt_len = (collect_q ? hold_len : 12'd0) + {8'd0, head_nbytes} + LQ_FCS_BYTES[11:0];
  wire runt_nostamp = collect_q ? !hold_stamped_q : !stamp_match;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_valid     <= 1'b0;
      event_status    <= {LQ_RXST_W{1'b0}};
      event_len       <= 12'd0;
      event_broadcast <= 1'b0;
      event_multicast <= 1'b0;
      event_lost      <= {LOST_W{1'b0}};
      event_nostamp   <= 1'b0;
      overflow        <= 1'b0;
    end else begin
      if (emit_end || emit_abort || emit_lost || drop_runt) begin
        event_valid <= 1'b1;
      end else if (event_ready) begin
        event_valid <= 1'b0;
      end
      if (drop_runt) begin
        event_status    <= LQ_RXST_RUNT;
        event_len       <= runt_len;
        event_broadcast <= 1'b0;
        event_multicast <= 1'b0;
        event_lost      <= head_lost;
        event_nostamp   <= runt_nostamp;
      end else if (emit_end) begin
        event_status    <= head_status;
        event_len       <= (start_pass ? 12'd0 : len_q) + {8'd0, head_nbytes} + LQ_FCS_BYTES[11:0];
        event_broadcast <= start_pass ? head_bcast : bcast_q;
        event_multicast <= start_pass ? head_mcast : mcast_q;
        event_lost      <= head_lost;
        event_nostamp   <= start_pass ? !stamp_match : nostamp_q;
      end else if (emit_abort || emit_lost) begin
        event_status    <= LQ_RXST_ABORT;
        event_len       <= 12'd0;
        event_broadcast <= 1'b0;
        event_multicast <= 1'b0;
        event_lost      <= {LOST_W{1'b0}};
        event_nostamp   <= emit_abort && nostamp_q;
      end
      overflow <= pop && head_eof && (head_status == LQ_RXST_OFLOW);
    end
  end

endmodule
