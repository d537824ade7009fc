// ============================================================================
// lq_buf_chk.sv : bound assertions of the shared buffer
// ============================================================================

module lq_buf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         run,
    // header and commit interfaces
    input logic         hdr_valid,
    input logic         pcm_valid,
    input logic         pcm_metv,
    input logic [  7:0] pcm_meter,
    input logic         pcm_rsp_valid,
    input logic         enq_valid,
    input logic [ 10:0] enq_mask,
    input logic [129:0] enq_rec,
    input logic [ 10:0] free_valid,
    input logic [ 32:0] free_class,
    input logic [ 10:0] disc_valid,
    input logic [ 10:0] disc_ready,
    input logic [307:0] disc_rec,
    input logic [ 10:0] rreq_valid,
    input logic [ 10:0] rreq_ready,
    input logic [428:0] rreq_rec,
    input logic         rd_valid,
    input logic [  3:0] rd_port,
    input logic         rd_last,
    input logic [ 10:0] rd_credit,
    input logic [ 10:0] rx_valid,
    input logic [ 10:0] rx_ready,
    input logic [ 10:0] rx_sof,
    input logic [ 10:0] rx_eof,
    // decisions
    input logic         dec_valid,
    input logic [ 10:0] dec_mask,
    input logic [  2:0] dec_class,
    input logic         desc_rel_valid,
    input logic [ 10:0] desc_rel_mask,
    input logic [  2:0] desc_rel_class,
    // slot pipeline
    input logic [  3:0] cal_b_port,
    input logic         cal_b_write,
    input logic [  3:0] cal_c_port,
    input logic         cal_c_write,
    input logic [ 10:0] wr_req,
    input logic [153:0] wr_chunk,
    input logic         wk_grant,
    input logic [ 13:0] wk_cand_chunk,
    input logic         c_pkt_en_q,
    input logic         c_link_en_q,
    input logic [ 10:0] pop_grant,
    input logic [ 10:0] pop_owner,
    input logic [ 43:0] rd_cand_copies,
    input logic [  3:0] wk_cand_copies,
    input logic [  3:0] wk_cand_count,
    input logic         rel_c,
    input logic [ 13:0] rel_chunk_c,
    input logic [  3:0] rel_copies_c,
    input logic [  3:0] rel_count_c,
    input logic         b_write,
    input logic         b_read,
    input logic         b_walk,
    input logic [ 10:0] wr_grant,
    input logic [ 10:0] rd_grant,
    input logic [ 10:0] rd_cand_start,
    input logic [153:0] rd_cand_chunk,
    input logic         c_pkt_we_q,
    input logic         c_rel_q,
    input logic [ 13:0] c_pkt_addr_q,
    input logic         c_pop_q,
    input logic [ 21:0] hold_valid,
    input logic [307:0] hold_chunk,
    input logic [ 21:0] open_valid,
    input logic [307:0] open_first,
    // chunk accounting
    input logic [ 14:0] free_count,
    input logic         pop_valid,
    input logic         pop_ok,
    input logic [ 13:0] pop_chunk,
    input logic         push_valid,
    input logic [ 13:0] push_chunk,
    input logic         cd_valid,
    input logic [  4:0] cd_free,
    input logic         count_overflow,
    // owners of chunks in frames
    input logic [ 10:0] cm_pop,
    input logic         drop_valid,
    input logic         wk_active
);

  localparam int NP = 11;
  localparam int NCHUNK = 16384;
  localparam int CW = 14;
  localparam int DESC_1G = 1024;
  localparam int DESC_10G = 2048;
  localparam int CREDITS = 2;
  `include "lq_defs.vh"
  localparam int CM_LAT = LQ_PSFP_CM_LAT;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Interface rules
  // ==========================================================================
  a_hdr_spacing :
  assert property (hdr_valid |=> !hdr_valid [* 3]);
  a_pcm_answer :
  assert property (pcm_valid |-> ##CM_LAT pcm_rsp_valid);
  a_pcm_meter_spacing :
  assert property (pcm_valid && pcm_metv |=> !(pcm_valid && pcm_metv && (pcm_meter == $past(
      pcm_meter
  ))));
  a_enq_mask :
  assert property (enq_valid |-> enq_mask != 11'd0);

  // copies refused for their queue maximum SDU
  a_refused_apart :
  assert property (enq_valid && desc_rel_valid |-> (enq_mask & desc_rel_mask) == 11'd0);
  a_refused_counted :
  assert property (enq_valid |-> int'(enq_rec[32+:4]) == $countones(
      enq_mask
  ) + (desc_rel_valid ? $countones(
      desc_rel_mask
  ) : 0));
  a_refused_walked :
  assert property (enq_valid && desc_rel_valid |-> cd_valid);
  a_one_read_port :
  assert property (rd_valid |-> rd_port < NP);
  a_no_count_loss :
  assert property (!count_overflow);
  a_cdq_room :
  assert property (cd_valid |-> cd_free != 5'd0);

  genvar gp;
  generate
    for (gp = 0; gp < NP; gp++) begin : g_port
      a_rreq_hold :
      assert property (rreq_valid[gp] && !rreq_ready[gp] |=> rreq_valid[gp] && $stable(
          rreq_rec[gp*39+:39]
      ));
      a_disc_hold :
      assert property (disc_valid[gp] && !disc_ready[gp] |=> disc_valid[gp] && $stable(
          disc_rec[gp*28+:28]
      ));
      a_disc_ready :
      assert property (disc_ready[gp] |-> disc_valid[gp]);
    end
  endgenerate

  // ==========================================================================
  // Exclusive bus ownership per slot
  // ==========================================================================
  // run rises only once the calendar pipeline holds real slots, and stays
  logic [1:0] since_reset;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_reset <= '0;
    else if (since_reset != 2'd3) since_reset <= since_reset + 2'd1;
  end

  a_run_after_fill :
  assert property (run |-> since_reset == 2'd3);
  a_run_stays :
  assert property (run |=> run);

  a_one_owner :
  assert property ($onehot0({b_write, b_read, b_walk}));
  a_write_slot :
  assert property (b_write |-> cal_b_write && wr_grant == (11'd1 << cal_b_port));
  a_read_slot :
  assert property (b_read |-> !cal_b_write && rd_grant == (11'd1 << cal_b_port));
  a_grant_owner :
  assert property ($onehot0(wr_grant) && $onehot0(rd_grant));
  a_owner_served :
  assert property (run && cal_b_write && wr_req[cal_b_port] |-> wr_grant[cal_b_port]);

  // the RAM command of each slot is the granted engine's own
  logic [ 10:0] wr_grant_q;
  logic [ 10:0] rd_grant_q;
  logic         wk_grant_q;
  logic [153:0] wr_chunk_q;
  logic [153:0] rd_chunk_q;
  logic [ 13:0] wk_chunk_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_grant_q <= '0;
      rd_grant_q <= '0;
      wk_grant_q <= 1'b0;
    end else begin
      wr_grant_q <= wr_grant;
      rd_grant_q <= rd_grant;
      wk_grant_q <= wk_grant;
    end
  end
  logic [43:0] rd_copies_q;
  logic [ 3:0] wk_copies_q;
  logic [ 3:0] wk_count_q;
  always_ff @(posedge clk) begin
    wr_chunk_q  <= wr_chunk;
    rd_chunk_q  <= rd_cand_chunk;
    wk_chunk_q  <= wk_cand_chunk;
    rd_copies_q <= rd_cand_copies;
    wk_copies_q <= wk_cand_copies;
    wk_count_q  <= wk_cand_count;
  end

  a_access_write :
  assert property (c_pkt_en_q && c_pkt_we_q |-> cal_c_write && !wk_grant_q &&
      wr_grant_q == (11'd1 << cal_c_port) && c_pkt_addr_q == wr_chunk_q[cal_c_port*CW+:CW]);
  a_access_read :
  assert property (c_pkt_en_q && !c_pkt_we_q |-> !cal_c_write && !wk_grant_q &&
      rd_grant_q == (11'd1 << cal_c_port) && c_pkt_addr_q == rd_chunk_q[cal_c_port*CW+:CW]);
  a_access_walker :
  assert property (c_link_en_q && !c_pkt_en_q |-> wk_grant_q && wr_grant_q == 11'd0 &&
      rd_grant_q == 11'd0 && c_pkt_addr_q == wk_chunk_q);
  // a popped number goes to the engine granted the pop two cycles earlier
  logic [10:0] pop_grant_c_q;
  logic [10:0] pop_grant_d_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_grant_c_q <= '0;
      pop_grant_d_q <= '0;
    end else begin
      pop_grant_c_q <= pop_grant;
      pop_grant_d_q <= pop_grant_c_q;
    end
  end

  a_pop_owner :
  assert property (pop_valid |-> pop_owner == pop_grant_d_q && $onehot(pop_owner));

  // a release carries the granted reader's or walker's chunk and counts
  a_access_release :
  assert property (rel_c == (rd_grant_q != 11'd0 || wk_grant_q) &&
      (rel_c -> rel_chunk_c == c_pkt_addr_q));
  a_release_read :
  assert property (rel_c && !wk_grant_q |-> rel_count_c == 4'd1 &&
      rel_copies_c == rd_copies_q[cal_c_port*4+:4]);
  a_release_walk :
  assert property (rel_c && wk_grant_q |-> rel_count_c == wk_count_q &&
      rel_copies_c == wk_copies_q);

  a_access_granted :
  assert property (c_pkt_en_q == (wr_grant_q != 11'd0 || rd_grant_q != 11'd0) &&
      c_link_en_q == (c_pkt_en_q || wk_grant_q));

  // ==========================================================================
  // Written-up-to marks
  // ==========================================================================
  function automatic logic held_hit(input logic [13:0] chunk);
    held_hit = 1'b0;
    for (int m = 0; m < 2 * NP; m++) begin
      if (hold_valid[m] && hold_chunk[m*CW+:CW] == chunk) held_hit = 1'b1;
    end
  endfunction

  function automatic logic open_hit(input logic [13:0] chunk);
    open_hit = 1'b0;
    for (int m = 0; m < 2 * NP; m++) begin
      if (open_valid[m] && open_first[m*CW+:CW] == chunk) open_hit = 1'b1;
    end
  endfunction

  // every read and every walk touches a chunk that is already written
  a_no_read_above_mark :
  assert property (c_rel_q |-> !held_hit(c_pkt_addr_q));

  // a 10G read engine starts only a completely written frame
  a_fast_start_complete :
  assert property (b_read && (cal_b_port == 4'd8 || cal_b_port == 4'd9) &&
      rd_cand_start[cal_b_port] |-> !open_hit(
      rd_cand_chunk[cal_b_port*CW+:CW]
  ));

  // ==========================================================================
  // Chunk conservation and single release
  // ==========================================================================
  logic [NCHUNK-1:0] is_free;
  int                in_frames;
  int                held;

  always_comb begin
    held = 0;
    for (int m = 0; m < 2 * NP; m++) held += hold_valid[m];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      is_free   <= '1;
      in_frames <= 0;
    end else begin
      in_frames <= in_frames + c_pkt_we_q - push_valid;
      if (pop_valid && pop_ok) is_free[pop_chunk] <= 1'b0;
      if (push_valid) is_free[push_chunk] <= 1'b1;
    end
  end

  a_pop_free :
  assert property (pop_valid && pop_ok |-> is_free[pop_chunk]);
  a_no_double_release :
  assert property (push_valid |-> !is_free[push_chunk]);

  // A chunk write is counted in frames from the access cycle, a pop is in
  // flight for one cycle, and a push is in the free count one cycle early.
  a_conservation :
  assert property (run |->
      int'(free_count) + held + in_frames + int'(c_pkt_we_q) + int'(pop_valid && pop_ok) -
      int'(push_valid) == NCHUNK);

  // ==========================================================================
  // Chunks out of the free list
  // ==========================================================================
  // Every chunk is free or out of the free list, and a chunk out of it is a
  // held number or belongs to a frame. Once nothing can own a frame's chunk,
  // every chunk out of the list must be a held number again, or a chunk was
  // never freed.
  localparam int IDLE_CYCLES = 8;

  int taken;
  int frames_rx[NP];
  int copies_out[NP];
  int committing;
  logic [IDLE_CYCLES-1:0] idle_run;
  logic owners_empty;
  logic idle_long;

  always_comb begin
    owners_empty = committing == 0 && cd_free == 5'd16 && !wk_active && open_valid == '0;
    for (int p = 0; p < NP; p++) begin
      if (frames_rx[p] != 0 || copies_out[p] != 0) owners_empty = 1'b0;
    end
  end

  assign idle_long = &idle_run;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taken      <= 0;
      committing <= 0;
      idle_run   <= '0;
      for (int p = 0; p < NP; p++) begin
        frames_rx[p]  <= 0;
        copies_out[p] <= 0;
      end
    end else begin
      taken <= taken + int'(pop_valid && pop_ok) - int'(push_valid);
      committing <= committing + int'(cm_pop != '0) - int'(enq_valid) - int'(drop_valid);
      idle_run <= {idle_run[IDLE_CYCLES-2:0], owners_empty};
      for (int p = 0; p < NP; p++) begin
        frames_rx[p] <= frames_rx[p] + int'(rx_valid[p] && rx_ready[p] && rx_sof[p]) - int'(cm_pop[p]);
        copies_out[p] <= copies_out[p] + int'(enq_valid && enq_mask[p]) -
            int'(rd_valid && rd_last && rd_port == p) - int'(disc_valid[p] && disc_ready[p]);
      end
    end
  end

  // A pop has left the free count in the cycle of its answer, and a push
  // has joined it in the cycle of push_valid, before taken follows either.
  a_free_plus_taken :
  assert property (int'(free_count) + taken + int'(pop_valid && pop_ok) - int'(push_valid) == NCHUNK)
  else $error("buf: assertion a_free_plus_taken failed, %0d free and %0d taken", free_count, taken);

  a_taken_held :
  assert property (taken >= held)
  else $error("buf: assertion a_taken_held failed, %0d taken and %0d held numbers", taken, held);

  a_idle_none_taken :
  assert property (run && idle_long |-> taken == held)
  else
    $error(
        "buf: assertion a_idle_none_taken failed, %0d chunks out of the free list with no frame in the buffer",
        taken - held
    );

  c_idle_checked :
  cover property (run && idle_long && taken == held && in_frames == 0);

  // The cycles checked idle are printed, because a run that never reaches
  // an empty buffer tests nothing with the assertion above.
  int idle_checks = 0;
  always @(posedge clk) begin
    if (rst_n && run && idle_long) idle_checks <= idle_checks + 1;
  end

  final $display("buf: %0d cycles checked with the buffer empty, %0d chunks taken", idle_checks, taken);

  // ==========================================================================
  // Release bound of dropped frames
  // ==========================================================================
  // Once no frame is received or committed and no copy is queued, only the
  // commit-drop queue and the walker own chunks: 17 frames of at most 64
  // chunks, walked at two cycles a chunk (2,176 cycles), after the last
  // staged chunk is written in its port's next two write slots (84).
  localparam int DROP_FREE_BOUND = 2400;

  logic quiet;
  logic drop_path_empty;
  int   quiet_cycles;
  int   quiet_drained;
  int   quiet_periods;
  int   quiet_longest;
  int   quiet_most_frames;
  int   drop_frames;

  always_comb begin
    quiet = run && committing == 0;
    for (int p = 0; p < NP; p++) begin
      if (frames_rx[p] != 0 || copies_out[p] != 0) quiet = 1'b0;
    end
    drop_path_empty = taken == held && cd_free == 5'd16 && !wk_active;
    drop_frames = 16 - int'(cd_free) + int'(wk_active);
  end

  // Quiet periods that began with frames on the drop path are counted with
  // the most frames and the longest time the path took to empty, because
  // only they test the bound.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_cycles      <= 0;
      quiet_drained     <= -1;
      quiet_periods     <= 0;
      quiet_longest     <= 0;
      quiet_most_frames <= 0;
    end else if (!quiet) begin
      quiet_cycles  <= 0;
      quiet_drained <= -1;
    end else begin
      if (quiet_cycles <= DROP_FREE_BOUND) quiet_cycles <= quiet_cycles + 1;
      if (quiet_cycles == 0 && drop_frames != 0) begin
        quiet_periods <= quiet_periods + 1;
        if (drop_frames > quiet_most_frames) quiet_most_frames <= drop_frames;
      end
      if (quiet_cycles == 0 && drop_path_empty) quiet_drained <= 0;
      if (quiet_drained < 0 && drop_path_empty) begin
        quiet_drained <= quiet_cycles;
        if (quiet_cycles > quiet_longest) quiet_longest <= quiet_cycles;
      end
    end
  end

  // Nothing joins the drop path while the buffer is quiet, so the rule is
  // checked once a period.
  a_drop_free_bound :
  assert property (quiet_cycles == DROP_FREE_BOUND |-> drop_path_empty)
  else
    $error(
        "buf: assertion a_drop_free_bound failed, %0d chunks out of the free list, %0d commit drops queued, walker %0d, %0d cycles after the buffer went quiet",
        taken - held, 16 - cd_free, wk_active, DROP_FREE_BOUND
    );

  final
    $display(
        "buf: %0d quiet periods began with frames on the drop path, at most %0d, the longest emptied it in %0d cycles against %0d",
        quiet_periods, quiet_most_frames, quiet_longest, DROP_FREE_BOUND
    );

  // ==========================================================================
  // Descriptors
  // ==========================================================================
  int reserved[NP][8];
  int outstanding[NP];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) begin
        outstanding[p] <= 0;
        for (int c = 0; c < 8; c++) reserved[p][c] <= 0;
      end
    end else begin
      for (int p = 0; p < NP; p++) begin
        int delta_out;
        delta_out = 0;
        for (int c = 0; c < 8; c++) begin
          int delta;
          delta = 0;
          if (dec_valid && dec_mask[p] && dec_class == c) delta++;
          if (enq_valid && enq_mask[p] && enq_rec[36+:3] == c) delta--;
          if (desc_rel_valid && desc_rel_mask[p] && desc_rel_class == c) delta--;
          reserved[p][c] <= reserved[p][c] + delta;
        end
        if (dec_valid && dec_mask[p]) delta_out++;
        if (free_valid[p]) delta_out--;
        if (desc_rel_valid && desc_rel_mask[p]) delta_out--;
        outstanding[p] <= outstanding[p] + delta_out;
      end
    end
  end

  generate
    for (gp = 0; gp < NP; gp++) begin : g_desc
      a_enq_reserved :
      assert property (enq_valid && enq_mask[gp] |-> reserved[gp][enq_rec[36+:3]] > 0);
      a_desc_limit :
      assert property (outstanding[gp] <= ((gp == 8 || gp == 9) ? DESC_10G : DESC_1G));
      a_desc_nonneg :
      assert property (outstanding[gp] >= 0);
    end
  endgenerate

  // ==========================================================================
  // Read credit
  // ==========================================================================
  int credit[NP];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NP; p++) credit[p] <= CREDITS;
    end else begin
      for (int p = 0; p < NP; p++) begin
        credit[p] <= credit[p] - int'(rd_valid && rd_port == p) + int'(rd_credit[p]);
      end
    end
  end

  generate
    for (gp = 0; gp < NP; gp++) begin : g_credit
      a_credit_range :
      assert property (credit[gp] >= 0 && credit[gp] <= CREDITS);
    end
  endgenerate

  // ==========================================================================
  // Commit order
  // ==========================================================================
  // End instants are kept per port from the frame ends at the unit's
  // receive ports, on an unbounded count, in the queue order of the write
  // engines. No head is committed while a head of another port ended more
  // than LQ_ORDER_HOLD cycles before it.
  localparam int ENDS = 4;

  longint clock_count;
  longint ends[NP][ENDS];
  int     ends_head[NP];
  int     ends_count[NP];
  logic   in_frame[NP];
  logic   word_in[NP];
  logic   frame_end[NP];

  function automatic int rx_delay(int p);
    if (p == LQ_PORT_HOST) return LQ_RX_DELAY_HOST;
    if (p >= LQ_PORT_10G0) return LQ_RX_DELAY_10G;
    return LQ_RX_DELAY_1G;
  endfunction

  always_comb begin
    for (int p = 0; p < NP; p++) begin
      word_in[p]   = rx_valid[p] && rx_ready[p] && (rx_sof[p] || in_frame[p]);
      frame_end[p] = word_in[p] && rx_eof[p];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clock_count <= 0;
      for (int p = 0; p < NP; p++) begin
        ends_head[p]  <= 0;
        ends_count[p] <= 0;
        in_frame[p]   <= 1'b0;
      end
    end else begin
      clock_count <= clock_count + 1;
      for (int p = 0; p < NP; p++) begin
        if (word_in[p]) in_frame[p] <= !rx_eof[p];
        if (frame_end[p]) ends[p][(ends_head[p]+ends_count[p])%ENDS] <= clock_count - rx_delay(p);
        if (cm_pop[p]) ends_head[p] <= (ends_head[p] + 1) % ENDS;
        ends_count[p] <= ends_count[p] + int'(frame_end[p]) - int'(cm_pop[p]);
      end
    end
  end

  logic   order_kept;
  longint order_lead;
  always_comb begin
    order_kept = 1'b1;
    order_lead = 0;
    for (int p = 0; p < NP; p++) begin
      if (cm_pop[p]) begin
        if (ends_count[p] == 0) order_kept = 1'b0;
        for (int q = 0; q < NP; q++) begin
          if (q != p && ends_count[p] != 0 && ends_count[q] != 0 &&
              ends[p][ends_head[p]] - ends[q][ends_head[q]] > order_lead)
            order_lead = ends[p][ends_head[p]] - ends[q][ends_head[q]];
        end
      end
    end
    if (order_lead > LQ_ORDER_HOLD) order_kept = 1'b0;
  end

  a_commit_order :
  assert property (order_kept)
  else
    $error(
        "buf: assertion a_commit_order failed, commit %03h while another port's frame ended %0d cycles before it",
        $sampled(cm_pop),
        $sampled(order_lead)
    );

  generate
    for (gp = 0; gp < NP; gp++) begin : g_ends
      a_ends_range :
      assert property (ends_count[gp] >= 0 && ends_count[gp] <= ENDS);
    end
  endgenerate

endmodule

bind lq_buf lq_buf_chk u_lq_buf_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .run           (run),
    .hdr_valid     (hdr_valid),
    .pcm_valid     (pcm_valid),
    .pcm_metv      (pcm_metv),
    .pcm_meter     (pcm_meter),
    .pcm_rsp_valid (pcm_rsp_valid),
    .enq_valid     (enq_valid),
    .enq_mask      (enq_mask),
    .enq_rec       (enq_rec),
    .free_valid    (free_valid),
    .free_class    (free_class),
    .disc_valid    (disc_valid),
    .disc_ready    (disc_ready),
    .disc_rec      (disc_rec),
    .rreq_valid    (rreq_valid),
    .rreq_ready    (rreq_ready),
    .rreq_rec      (rreq_rec),
    .rd_valid      (rd_valid),
    .rd_port       (rd_port),
    .rd_last       (rd_last),
    .rd_credit     (rd_credit),
    .rx_valid      (rx_valid),
    .rx_ready      (rx_ready),
    .rx_sof        (rx_sof),
    .rx_eof        (rx_eof),
    .dec_valid     (dec_valid),
    .dec_mask      (dec_mask),
    .dec_class     (dec_class),
    .desc_rel_valid(desc_rel_valid),
    .desc_rel_mask (desc_rel_mask),
    .desc_rel_class(desc_rel_class),
    .cal_b_port    (cal_b_port),
    .cal_b_write   (cal_b_write),
    .cal_c_port    (cal_c_port),
    .cal_c_write   (cal_c_write),
    .wr_req        (wr_req),
    .wr_chunk      (wr_chunk),
    .wk_grant      (wk_grant),
    .wk_cand_chunk (wk_cand_chunk),
    .c_pkt_en_q    (u_slot.c_pkt_en_q),
    .c_link_en_q   (u_slot.c_link_en_q),
    .pop_grant     (pop_grant),
    .pop_owner     (pop_owner),
    .rd_cand_copies(rd_cand_copies),
    .wk_cand_copies(wk_cand_copies),
    .wk_cand_count (wk_cand_count),
    .rel_c         (rel_c),
    .rel_chunk_c   (rel_chunk_c),
    .rel_copies_c  (rel_copies_c),
    .rel_count_c   (rel_count_c),
    .b_write       (u_slot.b_write),
    .b_read        (u_slot.b_read),
    .b_walk        (u_slot.b_walk),
    .wr_grant      (wr_grant),
    .rd_grant      (rd_grant),
    .rd_cand_start (rd_cand_start),
    .rd_cand_chunk (rd_cand_chunk),
    .c_pkt_we_q    (u_slot.c_pkt_we_q),
    .c_rel_q       (u_slot.c_rel_q),
    .c_pkt_addr_q  (u_slot.c_pkt_addr_q),
    .c_pop_q       (u_slot.c_pop_q),
    .hold_valid    (hold_valid),
    .hold_chunk    (hold_chunk),
    .open_valid    (open_valid),
    .open_first    (open_first),
    .free_count    (free_count),
    .pop_valid     (pop_valid),
    .pop_ok        (pop_ok),
    .pop_chunk     (pop_chunk),
    .push_valid    (push_valid),
    .push_chunk    (push_chunk),
    .cd_valid      (cd_valid),
    .cd_free       (cd_free),
    .count_overflow(count_overflow),
    .cm_pop        (cm_pop),
    .drop_valid    (drop_valid),
    .wk_active     (u_walker.active_q)
);

// ============================================================================
// Chunk free list and done counts
// ============================================================================
// Shadow copy counts per chunk. A release is applied in its answer stage,
// one cycle after the access stage, as in the free list itself.
module lq_buf_free_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        init_done,
    input logic        pop_c,
    input logic        pop_valid,
    input logic        pop_ok,
    input logic [13:0] pop_chunk,
    input logic        rel_c,
    input logic [13:0] rel_chunk_c,
    input logic [ 3:0] rel_copies_c,
    input logic [ 3:0] rel_count_c,
    input logic        push_room,
    input logic        wb_room,
    input logic        push_valid,
    input logic [13:0] push_chunk,
    input logic [14:0] free_count,
    input logic        sweep,
    input logic [14:0] sweep_q,
    input logic [14:0] bump_q
);

  localparam int CHUNKS = 16384;

  logic [CHUNKS-1:0] held;
  logic [       3:0] released       [CHUNKS];
  logic [       3:0] copies         [CHUNKS];
  int                held_count;

  logic              rel_d;
  logic [      13:0] rel_chunk_d;
  logic [       3:0] rel_copies_d;
  logic [       3:0] rel_count_d;
  logic              last_e;
  logic [      13:0] last_chunk_e;
  logic              push_room_q;
  logic              wb_room_q;

  logic [       4:0] released_sum_d;
  logic              last_d;
  logic              popped;
  logic              same_d;
  logic              held_c;
  logic [       3:0] released_c;
  logic [       3:0] copies_c;
  logic [       4:0] released_sum_c;

  assign released_sum_d = released[rel_chunk_d] + rel_count_d;
  assign last_d = rel_d && (released_sum_d == {1'b0, rel_copies_d});
  assign popped = pop_valid && pop_ok;

  // Access stage, seen with the release ahead of it
  assign same_d = rel_d && (rel_chunk_d == rel_chunk_c);
  assign held_c = held[rel_chunk_c] && !(same_d && last_d);
  assign released_c = !same_d ? released[rel_chunk_c] : (last_d ? 4'd0 : released_sum_d[3:0]);
  assign copies_c = same_d ? rel_copies_d : copies[rel_chunk_c];
  assign released_sum_c = released_c + rel_count_c;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held         <= '0;
      held_count   <= 0;
      rel_d        <= 1'b0;
      last_e       <= 1'b0;
      last_chunk_e <= '0;
      push_room_q  <= 1'b0;
      wb_room_q    <= 1'b0;
      for (int c = 0; c < CHUNKS; c++) begin
        released[c] <= '0;
        copies[c]   <= '0;
      end
    end else begin
      rel_d        <= rel_c;
      rel_chunk_d  <= rel_chunk_c;
      rel_copies_d <= rel_copies_c;
      rel_count_d  <= rel_count_c;
      last_e       <= last_d;
      last_chunk_e <= rel_chunk_d;
      push_room_q  <= push_room;
      wb_room_q    <= wb_room;
      held_count   <= held_count + int'(popped) - int'(last_d);
      if (popped) held[pop_chunk] <= 1'b1;
      if (rel_d) begin
        copies[rel_chunk_d]   <= rel_copies_d;
        released[rel_chunk_d] <= last_d ? 4'd0 : released_sum_d[3:0];
        if (last_d) held[rel_chunk_d] <= 1'b0;
      end
    end
  end

  // Use by the buffer
  a_ops_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) pop_c || rel_c |-> init_done)
  else $error("buf: assertion a_ops_after_init failed, free list used before init done");

  a_rel_held :
  assert property (@(posedge clk) disable iff (!rst_n) rel_c |-> held_c)
  else $error("buf: assertion a_rel_held failed, chunk %0d released but not held", rel_chunk_c);

  a_rel_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_c |-> rel_copies_c != 4'd0 && rel_count_c != 4'd0 && released_sum_c <= {1'b0, rel_copies_c})
  else
    $error(
        "buf: assertion a_rel_counts failed, chunk %0d releases %0d of %0d copies after %0d",
        rel_chunk_c,
        rel_count_c,
        rel_copies_c,
        released_c
    );

  a_rel_same_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_c && released_c != 4'd0 |-> rel_copies_c == copies_c)
  else $error("buf: assertion a_rel_same_copies failed, chunk %0d copy count changed", rel_chunk_c);

  a_rel_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      rel_c |-> push_room_q && (wb_room_q || rel_copies_c <= rel_count_c))
  else $error("buf: assertion a_rel_room failed, release granted without room");

  // Free list
  a_pop_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> !held[pop_chunk])
  else $error("buf: assertion a_pop_not_held failed, chunk %0d handed out twice", pop_chunk);

  a_free_on_last_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_valid == last_e && (push_valid -> push_chunk == last_chunk_e))
  else
    $error(
        "buf: assertion a_free_on_last_copy failed, push %0d of chunk %0d, expected %0d of %0d",
        push_valid,
        push_chunk,
        last_e,
        last_chunk_e
    );

  // Done count sweep
  a_pop_swept :
  assert property (@(posedge clk) disable iff (!rst_n) popped |-> 15'(pop_chunk) < sweep_q)
  else $error("buf: assertion a_pop_swept failed, chunk %0d handed out at sweep %0d", pop_chunk, sweep_q);

  a_bump_behind_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) bump_q <= sweep_q && sweep_q <= 15'(CHUNKS))
  else $error("buf: assertion a_bump_behind_sweep failed, counter %0d and sweep %0d", bump_q, sweep_q);

  a_sweep_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) sweep |-> !held[sweep_q[13:0]])
  else $error("buf: assertion a_sweep_not_held failed, sweep cleared held chunk %0d", sweep_q);

  a_free_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + held_count + int'(popped) == CHUNKS)
  else
    $error("buf: assertion a_free_conserved failed, %0d free and %0d held", free_count, held_count);

endmodule

bind lq_buf_free lq_buf_free_chk u_lq_buf_free_chk (.*);

// ============================================================================
// Shared pool and chunk references
// ============================================================================
// The charge unit's own counts must close: the room left in the shared pool,
// the shared use, the reserves and the chunks held back make up the buffer.
// Each chunk is released once per reference, and every reference made at
// commit is released by the time all chunks are free again.
module lq_buf_pool_chk (
    input logic               clk,
    input logic               rst_n,
    input logic signed [17:0] pool_left,
    input logic        [15:0] used,
    input logic        [1319:0] res_flat,
    input logic        [1319:0] room_flat,
    input logic        [1319:0] shared_flat,
    input logic               charge_apply,
    input logic               charge_pool,
    input logic        [10:0] charge_total,
    input logic               release_pool,
    input logic        [87:0] release_hit,
    input logic        [87:0] release_shared,
    input logic        [14:0] free_count,
    input logic        [21:0] hold_valid,
    input logic        [21:0] open_valid,
    input logic               pop_valid,
    input logic               push_valid,
    input logic               rel_c,
    input logic        [ 3:0] rel_count_c,
    input logic               rel_d,
    input logic               rel_multi_d,
    input logic        [ 3:0] done_now,
    input logic        [ 3:0] rel_count_d,
    input logic        [ 3:0] rel_copies_d,
    input logic               push_now,
    input logic               enq_valid,
    input logic        [129:0] enq_rec,
    input logic               drop_valid,
    input logic               cd_valid,
    input logic        [ 6:0] cd_ccnt
);

  localparam int NQ = 88;
  localparam int CW = 15;
  localparam int NCHUNK = 16384;
  localparam int HOLDBACK = 288;

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // ==========================================================================
  // Charge counts
  // ==========================================================================
  int reserved;
  int shared_sum;
  int pool_charged;

  always_comb begin
    reserved   = 0;
    shared_sum = 0;
    for (int q = 0; q < NQ; q++) begin
      reserved   += int'(res_flat[q*CW+:CW]);
      shared_sum += int'(shared_flat[q*CW+:CW]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pool_charged <= 0;
    else
      pool_charged <= pool_charged + ((charge_apply && charge_pool) ? int'(charge_total) : 0) -
          int'(release_pool);
  end

  // Reserves above the specification's limit wrap the pool count
  localparam int RESERVE_LIMIT = NCHUNK - HOLDBACK - 1024;

  a_pool_total :
  assert property (reserved > RESERVE_LIMIT || int'(pool_left) + int'(used) + reserved + HOLDBACK == NCHUNK)
  else
    $error(
        "buf: assertion a_pool_total failed, %0d left, %0d used, %0d reserved",
        pool_left,
        used,
        reserved
    );

  a_used_split :
  assert property (int'(used) == shared_sum + pool_charged && pool_charged >= 0)
  else
    $error(
        "buf: assertion a_used_split failed, %0d used, %0d shared in queues, %0d charged to dropped frames",
        used,
        shared_sum,
        pool_charged
    );

  genvar gq;
  generate
    for (gq = 0; gq < NQ; gq++) begin : g_queue
      a_release_charged :
      assert property (release_hit[gq] |->
          release_shared[gq] || room_flat[gq*CW+:CW] < res_flat[gq*CW+:CW])
      else $error("buf: assertion a_release_charged failed, queue %0d released below its charge", gq);
    end
  endgenerate

  // ==========================================================================
  // References
  // ==========================================================================
  // A chunk of a committed frame has one reference per copy, refused copies
  // included, and a chunk of a dropped frame one.
  longint made;
  longint freed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      made  <= 0;
      freed <= 0;
    end else begin
      made <= made + (enq_valid ? longint'(enq_rec[32+:4]) * longint'(enq_rec[14+:7]) : 0) +
          ((drop_valid && cd_valid) ? longint'(cd_ccnt) : 0);
      freed <= freed + (rel_c ? longint'(rel_count_c) : 0);
    end
  end

  a_refs_once :
  assert property (rel_d && rel_multi_d |-> done_now + rel_count_d <= rel_copies_d)
  else
    $error(
        "buf: assertion a_refs_once failed, %0d of %0d references released after %0d",
        rel_count_d,
        rel_copies_d,
        done_now
    );

  a_refs_free_last :
  assert property (rel_d |-> push_now == (!rel_multi_d || done_now + rel_count_d == rel_copies_d))
  else $error("buf: assertion a_refs_free_last failed, chunk freed before or after its last reference");

  a_refs_single :
  assert property (rel_d && !rel_multi_d |-> rel_count_d == rel_copies_d)
  else $error("buf: assertion a_refs_single failed, %0d of %0d references released at once", rel_count_d,
              rel_copies_d);

  a_refs_balance :
  assert property (freed <= made)
  else $error("buf: assertion a_refs_balance failed, %0d references released and %0d made", freed, made);

  // Every chunk free or a held number, nothing in flight. A held number can
  // still be an unwritten chunk of a committed frame, so no frame may be open.
  logic all_free;
  assign all_free = int'(free_count) + $countones(hold_valid) == NCHUNK && open_valid == '0 &&
      !pop_valid && !push_valid && !rel_c && !rel_d;

  a_refs_all_released :
  assert property (all_free |-> freed == made)
  else
    $error(
        "buf: assertion a_refs_all_released failed, %0d references made and %0d released with every chunk free",
        made,
        freed
    );

endmodule

bind lq_buf lq_buf_pool_chk u_lq_buf_pool_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .pool_left     (u_charge.pool_left_q),
    .used          (u_charge.used_q),
    .res_flat      (res_flat),
    .room_flat     (room_flat),
    .shared_flat   (shared_flat),
    .charge_apply  (u_charge.e2_apply),
    .charge_pool   (u_charge.e2_pool_q),
    .charge_total  (u_charge.e2_total),
    .release_pool  (u_charge.rel_pool),
    .release_hit   (u_charge.rel_hit),
    .release_shared(u_charge.rel_from_shared),
    .free_count    (free_count),
    .hold_valid    (hold_valid),
    .open_valid    (open_valid),
    .pop_valid     (pop_valid),
    .push_valid    (push_valid),
    .rel_c         (rel_c),
    .rel_count_c   (rel_count_c),
    .rel_d         (u_free.rel_d_q),
    .rel_multi_d   (u_free.rel_multi_d_q),
    .done_now      (u_free.done_now),
    .rel_count_d   (u_free.rel_count_d_q),
    .rel_copies_d  (u_free.rel_copies_d_q),
    .push_now      (u_free.push_now),
    .enq_valid     (enq_valid),
    .enq_rec       (enq_rec),
    .drop_valid    (drop_valid),
    .cd_valid      (cd_valid),
    .cd_ccnt       (cd_ccnt)
);
