// ============================================================================
// lq_egr_port.v : one port's frame reader, tag editor and launcher
// ============================================================================

module lq_egr_port #(
    parameter integer HOST = 0
) (
    clk,
    rst_n,
    time_sched,
    time_step,
    time_step_delta,
    tx_up,
    tx_path_up,
    cfg_pcp_rewrite,
    cfg_pcp_map,
    sel_valid,
    sel_ready,
    sel_rec,
    sel_start,
    sel_hold,
    rreq_valid,
    rreq_ready,
    rreq_rec,
    rd_valid,
    rd_data,
    rd_credit,
    tx_valid,
    tx_ready,
    tx_data,
    tx_sof,
    tx_eof,
    tx_nbytes,
    tx_hold,
    tx_launch,
    host_tuser,
    ts_valid,
    ts_ptp,
    ts_info,
    step_drop,
    cut_off
);

`include "lq_defs.vh"

  input  wire                    clk;
  input  wire                    rst_n;

  // time
  input  wire [LQ_SCHED_W-1:0]   time_sched;
  input  wire                    time_step;
  input  wire [LQ_SCHED_W-1:0]   time_step_delta;
  input  wire                    tx_up;
  input  wire                    tx_path_up;

  // settings
  input  wire                    cfg_pcp_rewrite;
  input  wire [23:0]             cfg_pcp_map;

  // selection hand-off
  input  wire                    sel_valid;
  output wire                    sel_ready;
  input  wire [LQ_DREC_W-1:0]    sel_rec;
  input  wire [LQ_SCHED_W-1:0]   sel_start;
  input  wire                    sel_hold;

  // frame reads
  output wire                    rreq_valid;
  input  wire                    rreq_ready;
  output wire [LQ_RREQ_W-1:0]    rreq_rec;
  input  wire                    rd_valid;
  input  wire [LQ_CHUNK_DW-1:0]  rd_data;
  output wire                    rd_credit;

  // transmit stream
  output wire                    tx_valid;
  input  wire                    tx_ready;
  output wire [LQ_WORD_W-1:0]    tx_data;
  output wire                    tx_sof;
  output wire                    tx_eof;
  output wire [LQ_NBYTES_W-1:0]  tx_nbytes;
  output wire                    tx_hold;
  output wire                    tx_launch;
  output wire [LQ_MTUSER_W-1:0]  host_tuser;

  // transmit timestamp records
  output wire                    ts_valid;
  output wire                    ts_ptp;
  output wire [19:0]             ts_info;

  // drop events
  output wire [1:0]              step_drop;
  output wire                    cut_off;

  // Held frames are pushed into the transmit FIFO this long before their
  // start time, so the first word is there before the launch toggle is.
  localparam [63:0] PUSH_ADVANCE = (HOST != 0) ? 64'd0 : 64'd96;

  // The launch pulse is raised one core cycle before the start time, because
  // the MAC's launch toggle flips at the edge after the pulse. The toggle then
  // flips 0 to 3 ns after the start time.
  localparam [63:0] LAUNCH_LEAD = 64'd3;

  // ==========================================================================
  // Frame contexts: head is being sent, next has its read requested
  // ==========================================================================
  reg                  next_valid_q;
  reg  [LQ_DREC_W-1:0] next_rec_q;
  reg  [63:0]          next_start_q;
  reg                  next_hold_q;
  reg                  next_req_done_q;
  reg                  next_drop_q;
  wire                 next_step_s0;

  reg                  head_valid_q;
  reg  [LQ_DREC_W-1:0] head_rec_q;
  reg  [63:0]          head_start_q;
  reg  [31:0]          head_launch_low_q;
  reg  [31:0]          head_launch_high_q;
  reg                  head_launch_up_q;
  reg                  head_hold_q;
  reg                  head_drop_q;
  reg                  head_started_q;
  reg                  head_in_mac_q;

  wire                 head_done_s0;
  wire                 head_take_s0;

  // An offer taken into an empty next context asks for its read in the same
  // cycle, to save a cycle of latency
  wire [LQ_RREQ_W-1:0] next_rreq_s0 = {next_rec_q[LQ_DREC_LEN_LSB+:LQ_LEN_W],
                                       next_rec_q[LQ_DREC_CLASS_LSB+:LQ_CLASS_W],
                                       next_rec_q[LQ_DREC_COPIES_LSB+:LQ_COPIES_W],
                                       next_rec_q[LQ_DREC_CCNT_LSB+:LQ_CCNT_W],
                                       next_rec_q[LQ_DREC_FIRST_LSB+:LQ_CHUNK_W]};
  wire [LQ_RREQ_W-1:0] sel_rreq_s0  = {sel_rec[LQ_DREC_LEN_LSB+:LQ_LEN_W],
                                       sel_rec[LQ_DREC_CLASS_LSB+:LQ_CLASS_W],
                                       sel_rec[LQ_DREC_COPIES_LSB+:LQ_COPIES_W],
                                       sel_rec[LQ_DREC_CCNT_LSB+:LQ_CCNT_W],
                                       sel_rec[LQ_DREC_FIRST_LSB+:LQ_CHUNK_W]};

  assign sel_ready  = ~next_valid_q;
  assign rreq_valid = next_valid_q ? ~next_req_done_q : sel_valid;
  assign rreq_rec   = next_valid_q ? next_rreq_s0 : sel_rreq_s0;

  // A time step discards every held frame that has not started. A held
  // frame chosen before the step can still be on its way from selection, so
  // held frames taken in the next microsecond are discarded too. A held
  // frame chosen after the step for the restarted list falls in that time
  // only when the hold lead of selection is about 7 us or more.
  localparam [8:0] STEP_WINDOW = 9'd333;

  reg  [8:0] step_window_q;
  reg        step_offer_q;
  wire       step_recent_s0 = time_step | (step_window_q != 9'd0) | step_offer_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_window_q <= 9'd0;
    end else if (time_step) begin
      step_window_q <= STEP_WINDOW;
    end else if (step_window_q != 9'd0) begin
      step_window_q <= step_window_q - 9'd1;
    end
  end

  // an offer made within the window stays marked until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_offer_q <= 1'b0;
    end else if (sel_valid & sel_ready) begin
      step_offer_q <= 1'b0;
    end else if (step_recent_s0 & sel_valid) begin
      step_offer_q <= 1'b1;
    end
  end

  // the next context moves to the head once the head has finished and the
  // next frame's read request has been taken
  assign head_take_s0 = next_valid_q & (next_req_done_q | (rreq_valid & rreq_ready)) &
                        (~head_valid_q | head_done_s0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q    <= 1'b0;
      next_rec_q      <= {LQ_DREC_W{1'b0}};
      next_start_q    <= 64'd0;
      next_hold_q     <= 1'b0;
      next_req_done_q <= 1'b0;
      next_drop_q     <= 1'b0;
    end else begin
      if (sel_valid & sel_ready) begin
        next_valid_q    <= 1'b1;
        next_rec_q      <= sel_rec;
        next_start_q    <= sel_start;
        next_hold_q     <= sel_hold;
        next_req_done_q <= rreq_ready;
        next_drop_q     <= sel_hold & step_recent_s0;
      end else if (head_take_s0) begin
        next_valid_q    <= 1'b0;
        next_req_done_q <= 1'b0;
        next_drop_q     <= 1'b0;
      end else begin
        if (rreq_valid & rreq_ready) begin
          next_req_done_q <= 1'b1;
        end
        if (next_step_s0) begin
          next_drop_q <= 1'b1;
        end
      end
    end
  end

  assign next_step_s0 = (time_step & next_valid_q & next_hold_q & ~next_drop_q) |
                        (step_recent_s0 & sel_valid & sel_ready & sel_hold);

  // ==========================================================================
  // Head frame geometry
  // ==========================================================================
  wire [LQ_LEN_W-1:0]  head_len_s0   = head_rec_q[LQ_DREC_LEN_LSB+:LQ_LEN_W];
  wire [LQ_LEN_W-1:0]  head_elen_s0  = head_rec_q[LQ_DREC_ELEN_LSB+:LQ_LEN_W];
  wire [LQ_EDIT_W-1:0] head_edit_s0  = head_rec_q[LQ_DREC_EDIT_LSB+:LQ_EDIT_W];
  wire [1:0]           head_ntags_s0 = head_rec_q[LQ_DREC_NTAGS_LSB+:2];
  wire [LQ_CLASS_W-1:0] head_class_s0 = head_rec_q[LQ_DREC_CLASS_LSB+:LQ_CLASS_W];

  // source and output word counts
  wire [8:0]           src_words_s0 = head_len_s0[LQ_LEN_W-1:3] + {8'd0, |head_len_s0[2:0]};
  wire [8:0]           out_words_s0 = head_elen_s0[LQ_LEN_W-1:3] + {8'd0, |head_elen_s0[2:0]};
  wire [3:0]           last_bytes_s0 = (head_elen_s0[2:0] == 3'd0) ? 4'd8 : {1'b0, head_elen_s0[2:0]};

  wire                 edit_insert_s0 = (head_edit_s0 == LQ_EDIT_INSERT);
  wire                 edit_remove_s0 = (head_edit_s0 == LQ_EDIT_REMOVE);

  // tags on the outgoing frame
  wire [1:0]           out_tags_s0 = edit_insert_s0 ? 2'd1 :
                                     edit_remove_s0 ? (head_ntags_s0 - 2'd1) : head_ntags_s0;

  // ==========================================================================
  // Chunk buffer, two places
  // ==========================================================================
  reg  [255:0]         chunk_q[0:1];
  reg                  chunk_wr_q;
  reg                  chunk_rd_q;
  reg  [1:0]           chunk_count_q;
  wire                 chunk_free_s0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_wr_q    <= 1'b0;
      chunk_rd_q    <= 1'b0;
      chunk_count_q <= 2'd0;
    end else begin
      if (rd_valid) begin
        chunk_wr_q <= ~chunk_wr_q;
      end
      if (chunk_free_s0) begin
        chunk_rd_q <= ~chunk_rd_q;
      end
      chunk_count_q <= chunk_count_q + {1'b0, rd_valid} - {1'b0, chunk_free_s0};
    end
  end

  always @(posedge clk) begin
    if (rd_valid) begin
      chunk_q[chunk_wr_q] <= rd_data;
    end
  end

  assign rd_credit = chunk_free_s0;

  // ==========================================================================
  // Source word window
  // ==========================================================================
  // out word k needs source words up to need(k): KEEP k, INSERT k,
  // REMOVE k + 1 (k >= 1). src_a holds word sc - 2 and src_b word sc - 1.
  reg  [63:0]          src_a_q;
  reg  [63:0]          src_b_q;
  reg  [8:0]           src_count_q;
  reg  [8:0]           out_index_q;

  wire [8:0]           need_s0 = (edit_remove_s0 && out_index_q != 9'd0) ?
                                 out_index_q + 9'd1 : out_index_q;
  wire                 src_real_s0 = (src_count_q < src_words_s0);
  wire                 src_have_s0 = chunk_count_q != 2'd0;
  wire [1:0]           src_word_sel_s0 = src_count_q[1:0];
  wire [63:0]          src_word_s0 = chunk_q[chunk_rd_q][{src_word_sel_s0, 6'd0}+:64];

  // The word consumed in this cycle joins the window at once, so an output
  // word leaves in the cycle its last source word is taken
  wire                 emit_ready_s0;
  wire [63:0]          win_a_s0;
  wire [63:0]          win_b_s0;
  wire                 emit_s0;
  wire                 consume_s0;

  // ==========================================================================
  // Head state
  // ==========================================================================
  // A held frame does not begin in a step cycle, because the time has moved
  // under its start and the step discards it instead
  wire                 gate_open_s0 = ~head_hold_q | head_started_q |
                                      (~time_step &
                                       ($signed(time_sched - (head_start_q - PUSH_ADVANCE)) >= 0));
  wire                 sending_s0   = head_valid_q & ~head_drop_q & gate_open_s0;
  wire                 last_out_s0  = (out_index_q == out_words_s0 - 9'd1);

  // A word offered in the cycle in which tx_up falls is thrown away by the
  // MAC, so only words emitted with tx_up high are in the transmit FIFO
  wire                 mac_take_s0;

  assign emit_s0 = head_valid_q & (out_index_q < out_words_s0) & emit_ready_s0 &
                   (head_drop_q | (sending_s0 & tx_ready));

  assign mac_take_s0 = emit_s0 & ~head_drop_q & tx_up;

  // consume real source words from the chunk buffer, then zero words to keep
  // the last output word aligned
  assign consume_s0 = head_valid_q & (src_count_q <= need_s0) &
                      (src_count_q < out_words_s0 + 9'd2) & (~src_real_s0 | src_have_s0);

  assign win_a_s0      = consume_s0 ? src_b_q : src_a_q;
  assign win_b_s0      = consume_s0 ? (src_real_s0 ? src_word_s0 : 64'd0) : src_b_q;
  assign emit_ready_s0 = (src_count_q + {8'd0, consume_s0} > need_s0);

  assign chunk_free_s0 = consume_s0 & src_real_s0 &
                         ((src_count_q[1:0] == 2'd3) | (src_count_q == src_words_s0 - 9'd1));

  assign head_done_s0 = head_valid_q & (out_index_q == out_words_s0) &
                        (src_count_q >= src_words_s0);

  // The launch time, the start less the lead, is kept as its low half, the
  // carry out of that half and the start's high half less one. The carry
  // picks the high half where the launch time is used, so no carry runs
  // over 32 bits.
  wire [32:0]          launch_low_s0 = {1'b0, next_start_q[31:0]} +
                                       {1'b0, 32'd0 - LAUNCH_LEAD[31:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q       <= 1'b0;
      head_rec_q         <= {LQ_DREC_W{1'b0}};
      head_start_q       <= 64'd0;
      head_launch_low_q  <= 32'd0;
      head_launch_high_q <= 32'd0;
      head_launch_up_q   <= 1'b0;
      head_hold_q        <= 1'b0;
      head_drop_q        <= 1'b0;
      head_started_q     <= 1'b0;
      head_in_mac_q      <= 1'b0;
      src_a_q            <= 64'd0;
      src_b_q            <= 64'd0;
      src_count_q        <= 9'd0;
      out_index_q        <= 9'd0;
    end else begin
      if (head_take_s0) begin
        head_valid_q       <= 1'b1;
        head_rec_q         <= next_rec_q;
        head_start_q       <= next_start_q;
        head_launch_low_q  <= launch_low_s0[31:0];
        head_launch_high_q <= next_start_q[63:32] - 32'd1;
        head_launch_up_q   <= launch_low_s0[32];
        head_hold_q        <= next_hold_q;
        head_drop_q        <= ~tx_up | next_drop_q | next_step_s0;
        head_started_q     <= 1'b0;
        head_in_mac_q      <= 1'b0;
        src_count_q        <= 9'd0;
        out_index_q        <= 9'd0;
      end else begin
        if (head_done_s0) begin
          head_valid_q <= 1'b0;
        end
        if (consume_s0) begin
          src_a_q     <= win_a_s0;
          src_b_q     <= win_b_s0;
          src_count_q <= src_count_q + 9'd1;
        end
        if (emit_s0) begin
          out_index_q    <= out_index_q + 9'd1;
          head_started_q <= 1'b1;
        end
        if (mac_take_s0) begin
          head_in_mac_q <= 1'b1;
        end
        // a time step discards a held frame not yet started, a transmit
        // reset cuts off the frame in progress
        if (head_valid_q & ~head_drop_q & head_hold_q & ~head_started_q & time_step) begin
          head_drop_q <= 1'b1;
        end
        if (head_valid_q & ~tx_up) begin
          head_drop_q <= 1'b1;
        end
      end
    end
  end

  wire head_step_s0 = head_valid_q & ~head_drop_q & head_hold_q & ~head_started_q & time_step &
                      ~head_take_s0 & tx_up;

  assign step_drop = {next_step_s0, head_step_s0};
  assign cut_off   = (head_valid_q & ~head_drop_q & ~tx_up & ~head_take_s0 &
                      (out_index_q < out_words_s0)) |
                     (head_take_s0 & ~tx_up & ~next_drop_q & ~next_step_s0);

  // ==========================================================================
  // Launch
  // ==========================================================================
  // A held frame's start time is queued when its first word goes out. A
  // short frame can be in the transmit FIFO completely, and its context
  // free, long before its start time, and the next held frame can then begin
  // before that launch, so two launches can wait. A held frame whose first
  // words are already in the transmit FIFO counts as launched, and a time
  // step moves its launch with the time base, so it leaves at the instant
  // that was planned.
  // read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire launch_lost_s0;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (HOST == 0) begin : g_launch
      reg  [ 1:0] launch_valid_q;
      reg  [31:0] launch_low_q   [0:1];
      reg  [31:0] launch_high_q  [0:1];
      reg  [31:0] launch_alt_q   [0:1];
      reg  [ 1:0] launch_up_q;
      reg         launch_rd_q;
      reg         launch_wr_q;
      reg  [ 2:0] launch_gap_q;

      // A queued launch time is kept as its low half, two candidates for its
      // high half (the second one more) and the carry out of the low half
      // that picks between them. A step adds its delta to the low half and
      // to the picked high half, once plain and once with a carry in, so no
      // add in the queue runs over 32 bits and the due test only selects.
      // The carry in rides on a constant low bit, so that the two high sums
      // do not share an adder.
      wire [31:0] high_now0 = launch_up_q[0] ? launch_alt_q[0] : launch_high_q[0];
      wire [31:0] high_now1 = launch_up_q[1] ? launch_alt_q[1] : launch_high_q[1];
      wire [32:0] step_low0 = {1'b0, launch_low_q[0]} + {1'b0, time_step_delta[31:0]};
      wire [32:0] step_low1 = {1'b0, launch_low_q[1]} + {1'b0, time_step_delta[31:0]};
      /* verilator lint_off UNUSEDSIGNAL */
      wire [32:0] step_alt0 = {high_now0, 1'b1} + {time_step_delta[63:32], 1'b1};
      wire [32:0] step_alt1 = {high_now1, 1'b1} + {time_step_delta[63:32], 1'b1};
      /* verilator lint_on UNUSEDSIGNAL */

      wire [63:0] launch_head = {launch_up_q[launch_rd_q] ? launch_alt_q[launch_rd_q] :
                                                            launch_high_q[launch_rd_q],
                                 launch_low_q[launch_rd_q]};

      // A held frame never sends its first word in a step cycle, so a push
      // never meets a step.
      wire        launch_push = mac_take_s0 & head_hold_q & (out_index_q == 9'd0);
      // The MAC needs launch pulses seven cycles apart, so a late launch
      // that meets the next one's start keeps that spacing
      wire        launch_due = launch_valid_q[launch_rd_q] & (launch_gap_q == 3'd0) &
                               ($signed(time_sched - launch_head) >= 0);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          launch_valid_q   <= 2'b00;
          launch_low_q[0]  <= 32'd0;
          launch_low_q[1]  <= 32'd0;
          launch_high_q[0] <= 32'd0;
          launch_high_q[1] <= 32'd0;
          launch_alt_q[0]  <= 32'd0;
          launch_alt_q[1]  <= 32'd0;
          launch_up_q      <= 2'b00;
          launch_rd_q      <= 1'b0;
          launch_wr_q      <= 1'b0;
          launch_gap_q     <= 3'd0;
        end else if (~tx_path_up) begin
          launch_valid_q <= 2'b00;
          launch_rd_q    <= 1'b0;
          launch_wr_q    <= 1'b0;
          launch_gap_q   <= 3'd0;
        end else begin
          if (time_step) begin
            launch_low_q[0]  <= step_low0[31:0];
            launch_low_q[1]  <= step_low1[31:0];
            launch_high_q[0] <= high_now0 + time_step_delta[63:32];
            launch_high_q[1] <= high_now1 + time_step_delta[63:32];
            launch_alt_q[0]  <= step_alt0[32:1];
            launch_alt_q[1]  <= step_alt1[32:1];
            launch_up_q      <= {step_low1[32], step_low0[32]};
          end
          if (launch_due & ~time_step) begin
            launch_valid_q[launch_rd_q] <= 1'b0;
            launch_rd_q                 <= ~launch_rd_q;
            launch_gap_q                <= 3'd6;
          end else if (launch_gap_q != 3'd0) begin
            launch_gap_q <= launch_gap_q - 3'd1;
          end
          if (launch_push) begin
            launch_valid_q[launch_wr_q] <= 1'b1;
            launch_low_q[launch_wr_q]   <= head_launch_low_q;
            launch_high_q[launch_wr_q]  <= head_launch_high_q;
            launch_alt_q[launch_wr_q]   <= head_start_q[63:32];
            launch_up_q[launch_wr_q]    <= head_launch_up_q;
            launch_wr_q                 <= ~launch_wr_q;
          end
        end
      end

      assign tx_launch      = launch_due & ~time_step & tx_path_up;
      assign launch_lost_s0 = launch_push & launch_valid_q[launch_wr_q] & ~tx_launch;
    end else begin : g_no_launch
      // the host port launches nothing, so steps do not concern it here
      /* verilator lint_off UNUSEDSIGNAL */
      wire [LQ_SCHED_W-1:0] unused_delta = time_step_delta;
      wire [31:0] unused_launch_low  = head_launch_low_q;
      wire [31:0] unused_launch_high = head_launch_high_q;
      wire        unused_launch_up   = head_launch_up_q;
      wire unused_path = tx_path_up;
      /* verilator lint_on UNUSEDSIGNAL */
      assign tx_launch      = 1'b0;
      assign launch_lost_s0 = 1'b0;
    end
  endgenerate

  // ==========================================================================
  // Output word with tag edit
  // ==========================================================================
  wire [2:0]  pcp_map_s0  = cfg_pcp_map[{head_class_s0, 1'b0} + {2'd0, head_class_s0}+:3];
  wire [2:0]  tag_pcp_s0  = cfg_pcp_rewrite ? pcp_map_s0 : head_rec_q[LQ_DREC_PCP_LSB+:3];
  wire [11:0] tag_vid_s0  = head_rec_q[LQ_DREC_VID_LSB+:LQ_VID_W];
  wire        tag_dei_s0  = head_rec_q[LQ_DREC_DEI_BIT];
  wire        head_de_s0  = head_rec_q[LQ_DREC_DE_BIT];
  wire [31:0] tag_s0      = {tag_vid_s0[7:0], tag_pcp_s0, tag_dei_s0, tag_vid_s0[11:8], 8'h00, 8'h81};

  reg  [63:0] word_s0;
  always @(*) begin
    word_s0 = win_b_s0;
    if (edit_insert_s0) begin
      if (out_index_q == 9'd1) begin
        word_s0 = {tag_s0, win_b_s0[31:0]};
      end else if (out_index_q >= 9'd2) begin
        word_s0 = {win_b_s0[31:0], win_a_s0[63:32]};
      end
    end else if (edit_remove_s0) begin
      if (out_index_q == 9'd1) begin
        word_s0 = {win_b_s0[31:0], win_a_s0[31:0]};
      end else if (out_index_q >= 9'd2) begin
        word_s0 = {win_b_s0[31:0], win_a_s0[63:32]};
      end
    end
    // PCP rewrite of the outgoing outer tag
    if (cfg_pcp_rewrite && out_index_q == 9'd1 && out_tags_s0 != 2'd0) begin
      word_s0[55:53] = pcp_map_s0;
    end
    // drop eligible: DEI of the outer tag (byte 14) and of an inner tag (byte 18)
    if (head_de_s0 && out_index_q == 9'd1 && out_tags_s0 != 2'd0) begin
      word_s0[52] = 1'b1;
    end
    if (head_de_s0 && out_index_q == 9'd2 && out_tags_s0 == 2'd2) begin
      word_s0[20] = 1'b1;
    end
  end

  assign tx_valid  = head_valid_q & ~head_drop_q & sending_s0 & (out_index_q < out_words_s0) &
                     emit_ready_s0;
  assign tx_data   = word_s0;
  assign tx_sof    = (out_index_q == 9'd0);
  assign tx_eof    = last_out_s0;
  assign tx_nbytes = last_out_s0 ? last_bytes_s0 : 4'd8;
  assign tx_hold   = head_hold_q & (HOST == 0);

  assign host_tuser = {24'd0,
                       head_rec_q[LQ_DREC_PTP_BIT],
                       head_class_s0,
                       head_rec_q[LQ_DREC_INPORT_LSB+:LQ_PORT_W],
                       head_rec_q[LQ_DREC_ITIME_LSB+:LQ_ITIME_W]};

  // ==========================================================================
  // PTP fields of the outgoing frame
  // ==========================================================================
  // message type at byte 14 + 4n, sequence id at bytes 44 + 4n and 45 + 4n
  wire [6:0]  msg_byte_s0 = 7'd14 + {3'd0, out_tags_s0, 2'd0};
  wire [6:0]  seq_byte_s0 = 7'd44 + {3'd0, out_tags_s0, 2'd0};
  reg  [3:0]  ts_msg_q;
  reg  [7:0]  ts_seq_hi_q;
  reg  [7:0]  ts_seq_lo_q;
  wire [6:0]  seq_lo_byte_s0 = seq_byte_s0 + 7'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_msg_q    <= 4'd0;
      ts_seq_hi_q <= 8'd0;
      ts_seq_lo_q <= 8'd0;
    end else if (emit_s0) begin
      if (out_index_q == {5'd0, msg_byte_s0[6:3]}) begin
        ts_msg_q <= word_s0[{msg_byte_s0[2:0], 3'd0}+:4];
      end
      if (out_index_q == {5'd0, seq_byte_s0[6:3]}) begin
        ts_seq_hi_q <= word_s0[{seq_byte_s0[2:0], 3'd0}+:8];
      end
      if (out_index_q == {5'd0, seq_lo_byte_s0[6:3]}) begin
        ts_seq_lo_q <= word_s0[{seq_lo_byte_s0[2:0], 3'd0}+:8];
      end
    end
  end

  // A frame cut off by the transmit enable still reaches the wire with its
  // SFD, so it gets a record too, without PTP, to keep the stamp pairing in
  // step. After a transmit reset the MAC loses it and the pairing is cleared.
  wire ts_whole_s0 = mac_take_s0 & last_out_s0;
  wire ts_cut_s0   = head_valid_q & ~head_drop_q & head_in_mac_q & ~tx_up &
                     (out_index_q < out_words_s0);

  reg  ts_valid_q;
  reg  ts_ptp_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ts_valid_q <= 1'b0;
      ts_ptp_q   <= 1'b0;
    end else begin
      ts_valid_q <= (ts_whole_s0 | ts_cut_s0) & (HOST == 0);
      ts_ptp_q   <= head_rec_q[LQ_DREC_PTP_BIT] & ~ts_cut_s0;
    end
  end

  assign ts_valid = ts_valid_q;
  assign ts_ptp   = ts_ptp_q;
  assign ts_info  = {ts_msg_q, ts_seq_hi_q, ts_seq_lo_q};

endmodule
