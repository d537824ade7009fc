// ============================================================================
// tb_egr_port.sv : tag edits, cut-offs and time steps of one port
// ============================================================================
`timescale 1ns / 1ps

module tb_egr_port;

`include "lq_defs.vh"

  localparam integer FRAMES = 400;

  reg                       clk = 1'b0;
  reg                       rst_n = 1'b0;
  reg                       tx_up = 1'b1;
  reg                       tx_path_up = 1'b1;
  reg  [LQ_SCHED_W-1:0]     time_sched = 64'd1000;
  reg                       time_step = 1'b0;
  reg  [LQ_SCHED_W-1:0]     time_step_delta = '0;
  reg                       step_request = 1'b0;
  reg  [LQ_SCHED_W-1:0]     step_request_delta = '0;
  reg                       sel_valid = 1'b0;
  wire                      sel_ready;
  reg  [LQ_DREC_W-1:0]      sel_rec = '0;
  reg  [LQ_SCHED_W-1:0]     sel_start = '0;
  reg                       sel_hold = 1'b0;
  wire                      rreq_valid;
  reg                       rreq_ready = 1'b0;
  wire [LQ_RREQ_W-1:0]      rreq_rec;
  reg                       rd_valid = 1'b0;
  reg  [LQ_CHUNK_DW-1:0]    rd_data = '0;
  wire                      rd_credit;
  wire                      tx_valid;
  reg                       tx_ready = 1'b0;
  wire [LQ_WORD_W-1:0]      tx_data;
  wire                      tx_sof;
  wire                      tx_eof;
  wire [LQ_NBYTES_W-1:0]    tx_nbytes;
  wire                      tx_hold;
  wire                      tx_launch;
  wire [LQ_MTUSER_W-1:0]    host_tuser;
  wire                      ts_valid;
  wire                      ts_ptp;
  wire [19:0]               ts_info;
  wire [1:0]                step_drop;
  wire                      cut_off;
  longint                   start_ns = 1000;
  bit                       count_loaded = 1'b0;

  always #1.5 clk = ~clk;

  // A requested step moves the count in the cycle in which time_step is
  // high, as the time base does. The count starts at +start_ns.
  always @(posedge clk) begin
    time_sched      <= (count_loaded ? time_sched : 64'(start_ns)) + 64'd3 +
                       (step_request ? step_request_delta : 64'd0);
    count_loaded    <= 1'b1;
    time_step       <= step_request;
    time_step_delta <= step_request ? step_request_delta : 64'd0;
  end

  lq_egr_port #(
      .HOST(0)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .time_sched     (time_sched),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .tx_up          (tx_up),
      .tx_path_up     (tx_path_up),
      .cfg_pcp_rewrite(1'b0),
      .cfg_pcp_map    (24'hFAC688),
      .sel_valid      (sel_valid),
      .sel_ready      (sel_ready),
      .sel_rec        (sel_rec),
      .sel_start      (sel_start),
      .sel_hold       (sel_hold),
      .rreq_valid     (rreq_valid),
      .rreq_ready     (rreq_ready),
      .rreq_rec       (rreq_rec),
      .rd_valid       (rd_valid),
      .rd_data        (rd_data),
      .rd_credit      (rd_credit),
      .tx_valid       (tx_valid),
      .tx_ready       (tx_ready),
      .tx_data        (tx_data),
      .tx_sof         (tx_sof),
      .tx_eof         (tx_eof),
      .tx_nbytes      (tx_nbytes),
      .tx_hold        (tx_hold),
      .tx_launch      (tx_launch),
      .host_tuser     (host_tuser),
      .ts_valid       (ts_valid),
      .ts_ptp         (ts_ptp),
      .ts_info        (ts_info),
      .step_drop      (step_drop),
      .cut_off        (cut_off)
  );

  // --------------------------------------------------------------------------
  // frames: source bytes and the expected edited bytes
  // --------------------------------------------------------------------------
  byte unsigned src_bytes[FRAMES][$];
  byte unsigned exp_bytes[FRAMES][$];
  int           frame_len[FRAMES];
  int           errors = 0;
  int           sent = 0;
  int           checked = 0;
  int           credits = LQ_RD_CREDITS;
  int           cycles = 0;
  bit           frame_held[FRAMES];
  longint       frame_start[FRAMES];
  int           de_double_tagged = 0;

  // --------------------------------------------------------------------------
  // time steps
  // --------------------------------------------------------------------------
  // With +steps the run makes STEPS time steps of up to 3 us either way.
  // Events are stamped with the value of cycles at the clock edge that
  // samples them: the edge after a frame's choice, the first edge that sees
  // it offered, the edge that takes it, the edge that samples time_step
  // high, the edge that takes its first word and the edge of its launch.
  // Selection offers the start planned at the choice, and a step does not
  // move it. A held frame is discarded and counted once on step_drop when
  // the MAC had not taken its first word before a step cycle and it was
  // offered no later than STEP_WINDOW cycles (1 us) after that step cycle.
  // This covers frames in a context, offers waiting across the step and
  // offers made in the window. Every other frame must leave, and a launch
  // already owed moves with the step. In the random run no held frame is
  // chosen in the 400 cycles after a step, because selection holds none
  // while the restarted gates stay closed.
  localparam integer STEPS       = 10;
  localparam integer STEP_QUIET  = 400;
  localparam integer STEP_SPAN   = 8;
  localparam integer STEP_ZONE   = 10;
  localparam integer STEP_WINDOW = 333;
  int           step_from[STEPS] = '{20, 45, 100, 125, 180, 205, 260, 285, 335, 372};
  bit           step_mode = 1'b0;
  bit           handoff_mode = 1'b0;
  int           step_index = 0;
  int           step_cycle[$];
  longint       step_delta[$];
  int           last_step = -STEP_QUIET;
  longint       step_shift = 0;
  longint       last_start = 0;
  int           choice_cycle[FRAMES];
  int           offer_cycle[FRAMES];
  int           hand_cycle[FRAMES];
  int           first_cycle[FRAMES];
  int           launch_cycle[FRAMES];
  bit           step_lost_frame[FRAMES];
  int           step_lost = 0;
  int           step_drops = 0;

  // first step that discards frame n, or -1; seen is the first-word stamp,
  // or -1 for a frame that never started
  function automatic int discard_step(int n, int seen);
    if (!frame_held[n]) return -1;
    foreach (step_cycle[i]) begin
      if (offer_cycle[n] <= step_cycle[i] + STEP_WINDOW && (seen < 0 || seen >= step_cycle[i])) return i;
    end
    return -1;
  endfunction

  function automatic bit step_discards(int n, int seen);
    return discard_step(n, seen) >= 0;
  endfunction

  // scripted frames of +step_handoff
  bit           mac_slow = 1'b0;
  bit           script_held = 1'b0;
  longint       script_lead = 0;
  longint       script_gap = 100;
  int           script_len = 0;

  task automatic build(int n);
    int len = 60 + $urandom_range(0, 200);
    int edit = $urandom_range(0, 2);
    int ntags = (edit == 1) ? 0 : (edit == 2) ? $urandom_range(1, 2) : $urandom_range(0, 2);
    bit [11:0] vid = 12'($urandom);
    bit [2:0] pcp = 3'($urandom);
    int elen;
    int out_tags;
    bit drop_eligible;
    logic [LQ_DREC_W-1:0] rec;
    if (handoff_mode && script_len > 0) len = script_len;
    if (len < 18 + 4 * ntags) len = 18 + 4 * ntags;
    src_bytes[n] = {};
    for (int i = 0; i < len; i++) src_bytes[n].push_back(8'($urandom));
    for (int t = 0; t < ntags; t++) begin
      src_bytes[n][12 + 4 * t] = 8'h81;
      src_bytes[n][13 + 4 * t] = 8'h00;
    end
    exp_bytes[n] = {};
    if (edit == 1) begin
      for (int i = 0; i < 12; i++) exp_bytes[n].push_back(src_bytes[n][i]);
      exp_bytes[n].push_back(8'h81);
      exp_bytes[n].push_back(8'h00);
      exp_bytes[n].push_back({pcp, 1'b0, vid[11:8]});
      exp_bytes[n].push_back(vid[7:0]);
      for (int i = 12; i < len; i++) exp_bytes[n].push_back(src_bytes[n][i]);
    end else if (edit == 2) begin
      for (int i = 0; i < len; i++) if (i < 12 || i >= 16) exp_bytes[n].push_back(src_bytes[n][i]);
    end else begin
      for (int i = 0; i < len; i++) exp_bytes[n].push_back(src_bytes[n][i]);
    end
    // a drop-eligible copy leaves with DEI set in every tag it carries
    drop_eligible = ($urandom_range(0, 1) == 1);
    out_tags = (edit == 1) ? 1 : (edit == 2) ? ntags - 1 : ntags;
    if (drop_eligible && out_tags >= 1) exp_bytes[n][14] = exp_bytes[n][14] | 8'h10;
    if (drop_eligible && out_tags >= 2) exp_bytes[n][18] = exp_bytes[n][18] | 8'h10;
    if (drop_eligible && out_tags == 2) de_double_tagged++;
    elen = exp_bytes[n].size();
    frame_len[n] = len;
    rec = '0;
    rec[LQ_DREC_LEN_LSB+:LQ_LEN_W] = LQ_LEN_W'(len);
    rec[LQ_DREC_ELEN_LSB+:LQ_LEN_W] = LQ_LEN_W'(elen);
    rec[LQ_DREC_CCNT_LSB+:LQ_CCNT_W] = LQ_CCNT_W'((len + 31) / 32);
    rec[LQ_DREC_EDIT_LSB+:LQ_EDIT_W] = LQ_EDIT_W'(edit);
    rec[LQ_DREC_NTAGS_LSB+:2] = 2'(ntags);
    rec[LQ_DREC_VID_LSB+:LQ_VID_W] = vid;
    rec[LQ_DREC_PCP_LSB+:3] = pcp;
    rec[LQ_DREC_DE_BIT] = drop_eligible;
    rec[LQ_DREC_FIRST_LSB+:LQ_CHUNK_W] = LQ_CHUNK_W'(n);
    // A third of the frames are held (half with steps, as the quiet time
    // after each step holds none), to a start up to 600 ns ahead. Start
    // times rise from frame to frame, as selection plans them. The scripted
    // run sets hold, lead and spacing itself.
    frame_held[n]  = ($urandom_range(0, step_mode ? 1 : 2) == 0) && (cycles - last_step >= STEP_QUIET);
    frame_start[n] = longint'(time_sched) + step_shift + longint'($urandom_range(0, 600));
    if (handoff_mode) begin
      frame_held[n]  = script_held;
      frame_start[n] = longint'(time_sched) + step_shift + script_lead;
    end
    if (n > 0 && frame_start[n] < last_start + (handoff_mode ? script_gap : 100))
      frame_start[n] = last_start + (handoff_mode ? script_gap : 100);
    last_start      = frame_start[n];
    choice_cycle[n] = cycles + 1;
    offer_cycle[n]  = cycles + 1;

    // The record changes at the edge of a hand-off in the scripted run, so
    // it is driven like a register to keep that edge's sample.
    sel_rec   <= rec;
    sel_hold  <= frame_held[n];
    sel_start <= frame_start[n];
  endtask

  // read engine model: chunks of accepted requests, in order, under credit
  int req_q[$];
  int chunk_frame = -1;
  int chunk_index = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    rreq_ready <= ($urandom_range(0, 3) != 0);
    tx_ready   <= ($urandom_range(0, 4) != 0) && (!mac_slow || (cycles % 4) == 0);
    rd_valid   <= 1'b0;
    if (rd_credit) credits = credits + 1;
    if (rreq_valid && rreq_ready) req_q.push_back(int'(rreq_rec[LQ_RREQ_FIRST_LSB+:LQ_CHUNK_W]));
    if (chunk_frame < 0 && req_q.size() != 0) begin
      chunk_frame = req_q.pop_front();
      chunk_index = 0;
    end
    if (chunk_frame >= 0 && credits > 0 && $urandom_range(0, 2) == 0) begin
      logic [LQ_CHUNK_DW-1:0] chunk;
      for (int b = 0; b < 32; b++) begin
        int k;
        k = chunk_index * 32 + b;
        chunk[b*8+:8] = (k < frame_len[chunk_frame]) ? src_bytes[chunk_frame][k] : 8'hxx;
      end
      rd_data  <= chunk;
      rd_valid <= 1'b1;
      credits  = credits - 1;
      chunk_index++;
      if (chunk_index * 32 >= frame_len[chunk_frame]) chunk_frame = -1;
    end
    if (cycles > 400000) begin
      $display("watchdog after %0d cycles, %0d frames checked", cycles, checked);
      $display("TEST FAILED");
      $finish;
    end
  end

  // --------------------------------------------------------------------------
  // transmit domain cut-offs
  // --------------------------------------------------------------------------
  // tx_up falls after frames CUT_AT, with the transmit domain going down
  // (CUT_DOMAIN, tx_path_up falls too) or only the enable cleared, in
  // mid-frame (CUT_ENABLE) or right after the last word of a held frame
  // whose launch is still due (CUT_BETWEEN). The cut frame and any frame
  // taken from selection while tx_up is low may be lost, and each of them
  // must be counted by cut_off. Every frame selected after tx_up has risen
  // again must leave intact.
  localparam integer CUTS = 5;
  localparam integer CUT_DOMAIN = 0;
  localparam integer CUT_ENABLE = 1;
  localparam integer CUT_BETWEEN = 2;
  int cut_at[CUTS] = '{80, 160, 240, 320, 360};
  int cut_kind[CUTS] = '{CUT_DOMAIN, CUT_ENABLE, CUT_BETWEEN, CUT_DOMAIN, CUT_ENABLE};
  int cut_index = 0;
  int down_cycles = 0;
  int first_safe = 0;
  int lost = 0;
  int aborts = 0;

  always @(posedge clk) begin
    if (rst_n && cut_off) aborts++;
  end

  function automatic logic [63:0] first_word(int n);
    for (int b = 0; b < 8; b++) first_word[b*8+:8] = exp_bytes[n][b];
  endfunction

  // --------------------------------------------------------------------------
  // launch of held frames
  // --------------------------------------------------------------------------
  // A held frame's first word goes out no earlier than 96 ns before its
  // start. Each held frame that starts gets one launch, in order, sampled at
  // the first clock edge at or after its start and after its first word.
  // The MAC keeps the frames in its FIFO while only the enable is clear, so
  // their launches must still come. Frames lost with the transmit domain
  // lose their launches.
  longint launch_q[$];
  longint first_at[$];
  int     launch_frame[$];
  int     launches = 0;
  int     enable_launches = 0;

  // owed launches at each step, and whether all of them cross a 2^32 ns
  // boundary with it
  int     step_owed[$];
  bit     step_cross[$];

  always @(posedge clk) begin
    if (rst_n && time_step) begin
      automatic bit carried = (launch_q.size() != 0);
      foreach (launch_q[i]) begin
        if ((launch_q[i] >>> 32) == ((launch_q[i] + longint'(time_step_delta)) >>> 32)) carried = 1'b0;
      end
      step_owed.push_back(launch_q.size());
      step_cross.push_back(carried);
    end
    if (!tx_path_up) begin
      launch_q.delete();
      first_at.delete();
      launch_frame.delete();
    end else if (rst_n) begin
      if (time_step) begin
        foreach (launch_q[i]) begin
          launch_q[i] = launch_q[i] + longint'(time_step_delta);
          first_at[i] = first_at[i] + longint'(time_step_delta);
        end
      end
      if (tx_launch && !tx_up) enable_launches++;
      if (tx_launch) begin
        if (launch_q.size() == 0) begin
          $display("ERROR launch with no held frame waiting");
          errors++;
        end else begin
          automatic longint due = launch_q.pop_front();
          automatic longint first = first_at.pop_front();
          automatic longint earliest = (due > first) ? due : first;
          launch_cycle[launch_frame.pop_front()] = cycles;
          if (longint'(time_sched) + 3 < due || longint'(time_sched) > earliest + 6) begin
            $display("ERROR launch at %0d, start %0d, first word at %0d", time_sched, due, first);
            errors++;
          end
          launches++;
        end
      end
    end
  end

  function automatic void held_first_word(int n);
    if (longint'(time_sched) < frame_start[n] - 96) begin
      $display("ERROR held frame %0d out at %0d, start %0d", n, time_sched, frame_start[n]);
      errors++;
    end
    launch_q.push_back(frame_start[n]);
    first_at.push_back(longint'(time_sched));
    launch_frame.push_back(n);
  endfunction

  // transmit timestamp records: one for every frame whose first word the
  // MAC took, a cut one included, because its SFD still reaches the wire
  int started = 0;
  int ts_records = 0;
  int ts_ptp_cut = 0;

  always @(posedge clk) begin
    if (rst_n && ts_valid) begin
      ts_records++;
      if (ts_ptp) ts_ptp_cut++;
    end
  end

  task automatic cut(int kind);
    tx_up <= 1'b0;
    if (kind == CUT_DOMAIN) tx_path_up <= 1'b0;
    // the waiting launch must fall inside the time with the enable clear
    down_cycles = (kind == CUT_BETWEEN) ? 60 + $urandom_range(0, 40) : 20 + $urandom_range(0, 60);
    first_safe  = FRAMES;
    cut_index++;
  endtask

  // transmit checker
  int out_pos = 0;
  always @(posedge clk) begin
    if (!tx_up) begin
      down_cycles--;
      if (down_cycles <= 0) begin
        tx_up      <= 1'b1;
        tx_path_up <= 1'b1;
        first_safe = sent + int'(sel_valid);
      end
    end else if (rst_n && tx_valid && tx_ready) begin
      if (tx_sof && out_pos == 0) begin
        started++;
        // frames that never started were dropped by a cut-off or a step
        while (checked < sent && first_word(checked) != tx_data) begin
          if (step_discards(checked, -1)) begin
            step_lost_frame[checked] = 1'b1;
            step_lost++;
          end else begin
            if (checked >= first_safe) begin
              $display("ERROR frame %0d selected with tx_up high never left", checked);
              errors++;
            end
            lost++;
          end
          checked++;
        end
        if (checked < FRAMES) begin
          first_cycle[checked] = cycles;
          if (step_discards(checked, cycles)) begin
            $display("ERROR held frame %0d left, though a step met it before its first word", checked);
            errors++;
          end
        end
        if (checked < FRAMES && frame_held[checked]) held_first_word(checked);
      end
      if (tx_sof != (out_pos == 0)) begin
        $display("ERROR frame %0d: sof %0d at byte %0d", checked, tx_sof, out_pos);
        errors++;
      end
      for (int b = 0; b < int'(tx_nbytes); b++) begin
        if (out_pos >= exp_bytes[checked].size() || tx_data[b*8+:8] !== exp_bytes[checked][out_pos]) begin
          if (errors < 10) $display("ERROR frame %0d byte %0d: seen %02h expected %02h", checked, out_pos,
                                    tx_data[b*8+:8], exp_bytes[checked][out_pos]);
          errors++;
        end
        out_pos++;
      end
      if (tx_eof) begin
        if (out_pos != exp_bytes[checked].size()) begin
          $display("ERROR frame %0d: %0d bytes sent, %0d expected", checked, out_pos, exp_bytes[checked].size());
          errors++;
        end
        // clear the enable between frames while this held frame waits
        if (cut_index < CUTS && checked >= cut_at[cut_index] && cut_kind[cut_index] == CUT_BETWEEN &&
            frame_held[checked] && launch_q.size() != 0 && longint'(time_sched) + 12 < launch_q[$]) begin
          cut(CUT_BETWEEN);
        end
        out_pos = 0;
        checked++;
      end else if (cut_index < CUTS && checked >= cut_at[cut_index] && cut_kind[cut_index] != CUT_BETWEEN &&
                   out_pos > 8) begin
        // cut this frame after the word just taken
        cut(cut_kind[cut_index]);
        lost++;
        out_pos = 0;
        checked++;
      end
    end
  end

  // A step waits in turn for a held frame that has not begun, a launch
  // still owed, a frame that is not held and has not begun, and a held
  // frame still offered
  function automatic bit step_wanted();
    int last;
    bit found;
    last  = sel_valid ? sent : sent - 1;
    found = 1'b0;
    if (!step_mode || step_index >= STEPS || step_request || !tx_up || sent < step_from[step_index]) return 1'b0;

    // Frames lost to a cut-off are told apart from discards only when no
    // step falls between the cut-off and the end of its losses
    if (checked < first_safe || (cut_index < CUTS && checked + STEP_ZONE >= cut_at[cut_index])) return 1'b0;
    if (sent >= step_from[step_index] + STEP_SPAN) return 1'b1;
    for (int n = checked; n <= last; n++) begin
      case (step_index % 4)
        0:       found |= frame_held[n] && first_cycle[n] < 0;
        1:       found |= launch_q.size() != 0;
        2:       found |= !frame_held[n] && first_cycle[n] < 0;
        default: found |= sel_valid && frame_held[sent];
      endcase
    end
    return found;
  endfunction

  // --------------------------------------------------------------------------
  // driver
  // --------------------------------------------------------------------------
  bit handed = 1'b0;

  // one clock: step and hand-off bookkeeping
  task automatic tick();
    @(posedge clk);
    step_shift = 0;
    handed     = 1'b0;
    if (step_request) begin
      step_request <= 1'b0;
      step_shift = longint'(step_request_delta);
      step_cycle.push_back(cycles + 1);
      step_delta.push_back(step_shift);
      last_step = cycles;
      last_start += step_shift;
    end
    if (sel_valid && sel_ready) begin
      hand_cycle[sent] = cycles;
      sent++;
      handed = 1'b1;
      sel_valid <= 1'b0;
    end
  endtask

  task automatic random_run();
    while (sent < FRAMES) begin
      tick();
      if (!handed && !sel_valid && tx_up && sent < FRAMES) begin
        build(sent);
        sel_valid <= 1'b1;
      end

      // alternate directions to keep the count well above 0
      if (step_wanted()) begin
        step_request       <= 1'b1;
        step_request_delta <= ((step_index % 2) == 0) ? 64'($urandom_range(30, 3000)) :
                                                        -64'($urandom_range(30, 3000));
        step_index++;
      end
    end
    wait (checked == FRAMES);
  endtask

  // --------------------------------------------------------------------------
  // scripted steps around hand-offs (+step_handoff)
  // --------------------------------------------------------------------------
  // Each phase starts with the port idle and ends with an unheld frame
  // that resolves every frame before it. intent is the fate the phase plans
  // for each frame (1 discarded, 0 kept). The rule above, applied to the
  // stamps seen, must give the same fate, the port must show it, and
  // step_drop must count the planned discards of the phase.
  int intent[FRAMES];
  int phase_first = 0;
  int phase_drops = 0;
  int phases = 0;

  task automatic give_up(string what);
    $display("ERROR %s", what);
    errors++;
    $display("%0d frames sent, %0d checked, %0d errors", sent, checked, errors);
    $display("TEST FAILED");
    $finish;
  endtask

  task automatic tick_to(int stamp);
    while (cycles < stamp) tick();
  endtask

  // the choice of frame sent, offered later with offer
  task automatic choose(bit held, longint lead, longint gap, int len, int fate);
    script_held = held;
    script_lead = lead;
    script_gap  = gap;
    script_len  = len;
    build(sent);
    intent[sent] = fate;
  endtask

  task automatic offer();
    sel_valid <= 1'b1;
    offer_cycle[sent] = cycles + 1;
  endtask

  task automatic taken(int limit);
    int n = sent;
    for (int i = 0; i < limit && sent == n; i++) tick();
    if (sent == n) give_up($sformatf("frame %0d not taken in %0d cycles", n, limit));
  endtask

  // requested now, seen by the port at the second edge from here
  task automatic step_now(longint delta);
    step_request       <= 1'b1;
    step_request_delta <= 64'(delta);
    tick();
  endtask

  // a phase starts clear of the last step's window
  task automatic phase_begin();
    if (step_cycle.size() != 0) tick_to(step_cycle[$] + STEP_WINDOW + 10);
    phase_first = sent;
    phase_drops = step_drops;
  endtask

  task automatic phase_end(string name);
    int want = 0;
    choose(1'b0, 0, 100, 0, 0);
    offer();
    taken(1000);
    for (int i = 0; i < 2000 && (checked < sent || launch_q.size() != 0); i++) tick();
    if (checked < sent || launch_q.size() != 0)
      give_up($sformatf("%s: %0d of %0d frames resolved, %0d launches owed", name, checked, sent, launch_q.size()));
    repeat (4) tick();
    for (int n = phase_first; n < sent; n++) want += int'(intent[n] == 1);
    if (step_drops - phase_drops != want) begin
      $display("ERROR %s: %0d step drops counted, %0d held frames discarded", name, step_drops - phase_drops, want);
      errors++;
    end
    phases++;
  endtask

  // A held frame being sent, one in the next context and one offer
  // waiting when the step comes. The first has its launch still owed, so it
  // is kept and its launch moves, and the other two are discarded.
  task automatic phase_in_flight(longint delta);
    int head;
    phase_begin();
    head = sent;
    choose(1'b1, 300, 100, 250, 0);
    offer();
    taken(50);
    choose(1'b1, 300, 400, 0, 1);
    offer();
    taken(50);
    choose(1'b1, 300, 400, 0, 1);
    offer();
    for (int i = 0; i < 300 && first_cycle[head] < 0; i++) tick();
    if (first_cycle[head] < 0) give_up($sformatf("held frame %0d never started", head));
    step_now(delta);
    taken(600);
    phase_end("in flight");
  endtask

  // The step comes between a held frame's choice and its hand-off, with the
  // held frame before it in the head context and not begun. A held frame
  // chosen after the step is offered in the window. All three are
  // discarded.
  task automatic phase_choice(longint delta);
    int step;
    phase_begin();
    choose(1'b1, 1500, 100, 0, 1);
    offer();
    taken(50);
    choose(1'b1, 0, 70, 0, 1);
    step_now(delta);
    step = step_cycle[$];
    tick_to(step + 7);
    offer();
    taken(50);
    choose(1'b1, 300, 100, 0, 1);
    offer();
    taken(600);
    phase_end("choice");
  endtask

  // After a step with the port idle: an unheld frame taken in the window
  // leaves, a held offer taken at the window's last cycle is discarded and
  // the held offer right after the window is kept.
  task automatic phase_window(longint delta);
    int step;
    phase_begin();
    step_now(delta);
    step = step_cycle[$];
    tick_to(step + 49);
    choose(1'b0, 0, 100, 0, 0);
    offer();
    taken(100);
    tick_to(step + STEP_WINDOW - 1);
    choose(1'b1, 300, 100, 0, 1);
    offer();
    taken(600);
    choose(1'b1, 300, 100, 0, 0);
    offer();
    taken(600);
    phase_end("window");
  endtask

  // A second step inside the first one's window: a held offer made just
  // after the first window ends lies in the second and is discarded, and
  // one made just after the second window ends is kept.
  task automatic phase_nested(longint first, longint second);
    int step;
    phase_begin();
    step_now(first);
    step = step_cycle[$];
    tick_to(step + 148);
    step_now(second);
    tick_to(step + STEP_WINDOW);
    choose(1'b1, 300, 100, 0, 1);
    offer();
    taken(100);
    step = step_cycle[$];
    tick_to(step + STEP_WINDOW);
    choose(1'b1, 300, 100, 0, 0);
    offer();
    taken(600);
    phase_end("nested");
  endtask

  // With the port idle, a held offer made so that it is taken in the step
  // cycle itself, with no other step in the window. It is discarded.
  task automatic phase_take_at_step(longint delta);
    phase_begin();
    choose(1'b1, 300, 100, 0, 1);
    step_now(delta);
    offer();
    taken(50);
    phase_end("take at step");
  endtask

  // A 1,500-byte frame ahead on a slow MAC and a frame in the next context
  // keep a held offer waiting from before the step until well after its
  // window. It is discarded when taken and never reaches the MAC.
  task automatic phase_late(longint delta);
    int step;
    phase_begin();
    mac_slow = 1'b1;
    choose(1'b0, 0, 100, 1500, 0);
    offer();
    taken(50);
    choose(1'b0, 0, 100, 0, 0);
    offer();
    taken(100);
    choose(1'b1, 300, 100, 0, 1);
    offer();
    repeat (4) tick();
    step_now(delta);
    step = step_cycle[$];
    taken(4000);
    if (hand_cycle[sent-1] <= step + STEP_WINDOW)
      give_up($sformatf("late offer %0d taken at %0d, step at %0d", sent - 1, hand_cycle[sent-1], step));
    mac_slow = 1'b0;
    phase_end("late");
  endtask

  // Two short held frames 64 ns apart: the step comes after the second
  // one's first word and before the first one's launch, so both entries of
  // the launch queue are owed and both launches move. wrap picks a delta
  // that carries both starts over a 2^32 ns boundary (up when delta is
  // positive, down otherwise), and delta is taken as it is when wrap is
  // clear.
  task automatic phase_launches(bit wrap, longint delta);
    int first;
    int second;
    longint boundary;
    phase_begin();
    first = sent;
    choose(1'b1, 300, 100, 20, 0);
    offer();
    taken(50);
    second = sent;
    choose(1'b1, 300, 64, 20, 0);
    offer();
    taken(50);
    for (int i = 0; i < 300 && first_cycle[second] < 0; i++) tick();
    if (first_cycle[second] < 0) give_up($sformatf("held frame %0d never started", second));
    if (wrap && delta > 0) begin
      boundary = ((frame_start[second] >>> 32) + 1) <<< 32;
      delta    = boundary - frame_start[first] + delta;
    end else if (wrap) begin
      boundary = (frame_start[first] >>> 32) <<< 32;
      delta    = boundary - frame_start[second] + delta;
    end
    $display("step of %0d ns at count %0d, launches owed at %0d and %0d", delta, time_sched, frame_start[first],
             frame_start[second]);
    step_now(delta);
    phase_end(wrap ? "launches across a boundary" : "launches");
  endtask

  // Forward steps are larger than the backward ones, so the count stays
  // above its start
  function automatic longint forward();
    return longint'($urandom_range(2000, 3000));
  endfunction

  function automatic longint backward();
    return -longint'($urandom_range(1500, 2000));
  endfunction

  task automatic handoff_run();
    cut_index = CUTS;
    repeat (20) tick();
    phase_in_flight(forward());
    phase_in_flight(backward());
    phase_choice(forward());
    phase_choice(backward());
    phase_window(forward());
    phase_window(backward());
    phase_nested(forward(), backward());
    phase_nested(backward(), forward());
    phase_take_at_step(forward());
    phase_take_at_step(backward());
    phase_late(forward());
    phase_late(backward());
    phase_launches(1'b1, longint'($urandom_range(300, 1500)));
    phase_launches(1'b1, -longint'($urandom_range(300, 1500)));
    phase_launches(1'b0, (longint'(1) <<< 32) + forward());
    phase_launches(1'b0, -(longint'(1) <<< 32) + backward());
  endtask

  // --------------------------------------------------------------------------
  // cases reached in the scripted run
  // --------------------------------------------------------------------------
  localparam integer CASES         = 14;
  localparam integer CASE_LAUNCHED = 0;
  localparam integer CASE_CONTEXT  = 1;
  localparam integer CASE_WAITING  = 2;
  localparam integer CASE_CHOSEN   = 3;
  localparam integer CASE_WINDOW   = 4;
  localparam integer CASE_LAST     = 5;
  localparam integer CASE_AFTER    = 6;
  localparam integer CASE_NESTED   = 7;
  localparam integer CASE_PLAIN    = 8;
  localparam integer CASE_AT_STEP  = 9;
  localparam integer CASE_LATE     = 10;
  localparam integer CASE_OWED     = 11;
  localparam integer CASE_CROSS    = 12;
  localparam integer CASE_LARGE    = 13;
  localparam integer PHASES        = 16;
  localparam integer STEP_COUNT    = 18;
  string case_name[CASES] = '{
      "launched held frame kept, launch moved",
      "held frame in a context discarded",
      "held offer waiting across the step discarded",
      "held frame chosen before the step and offered after it discarded",
      "held frame chosen after the step and offered in the window discarded",
      "held hand-off at the last cycle of the window discarded",
      "held offer in the first cycle after the window kept",
      "held offer after one window and in the next step's discarded",
      "unheld frame taken in the window kept",
      "held offer taken in the step cycle with no step before it discarded",
      "held offer waiting from the step until after its window discarded",
      "two held launches owed across the step, both moved",
      "two owed launches carried over a 2^32 ns boundary",
      "step of 2^32 ns or more with two launches owed"};

  task automatic handoff_checks();
    int reached[2][CASES];
    int planned = 0;
    int launched_held = 0;
    foreach (reached[d, c]) reached[d][c] = 0;
    for (int n = 0; n < sent; n++) begin
      automatic int i = discard_step(n, first_cycle[n]);
      automatic bit dropped = (i >= 0);
      if (intent[n] >= 0) planned++;
      if (intent[n] >= 0 && dropped != intent[n]) begin
        $display("ERROR frame %0d planned %s, the stamps seen (choice %0d offer %0d taken %0d first word %0d) give it %s",
                 n, intent[n] ? "discarded" : "kept", choice_cycle[n], offer_cycle[n], hand_cycle[n],
                 first_cycle[n], dropped ? "discarded" : "kept");
        errors++;
      end
      if (dropped != step_lost_frame[n]) begin
        $display("ERROR frame %0d %s, expected %s", n, step_lost_frame[n] ? "discarded" : "not discarded",
                 dropped ? "discarded" : "kept");
        errors++;
      end
      if (frame_held[n] && first_cycle[n] >= 0) launched_held++;
      if (dropped) begin
        automatic int step = step_cycle[i];
        automatic int d = int'(step_delta[i] < 0);
        if (hand_cycle[n] < step) reached[d][CASE_CONTEXT]++;
        else if (offer_cycle[n] < step) reached[d][CASE_WAITING]++;
        else if (choice_cycle[n] < step) reached[d][CASE_CHOSEN]++;
        else reached[d][CASE_WINDOW]++;
        if (hand_cycle[n] == step + STEP_WINDOW) reached[d][CASE_LAST]++;
        if (i > 0 && step - step_cycle[i-1] <= STEP_WINDOW && offer_cycle[n] > step_cycle[i-1] + STEP_WINDOW)
          reached[d][CASE_NESTED]++;
        if (hand_cycle[n] == step && (i == 0 || step_cycle[i-1] + STEP_WINDOW < step))
          reached[d][CASE_AT_STEP]++;
        if (offer_cycle[n] <= step && hand_cycle[n] > step + STEP_WINDOW) reached[d][CASE_LATE]++;
      end
      foreach (step_cycle[k]) begin
        automatic int step = step_cycle[k];
        automatic int d = int'(step_delta[k] < 0);
        if (frame_held[n] && !dropped && first_cycle[n] >= 0 && first_cycle[n] < step && launch_cycle[n] > step)
          reached[d][CASE_LAUNCHED]++;
        if (frame_held[n] && !dropped && first_cycle[n] >= 0 && choice_cycle[n] > step &&
            offer_cycle[n] == step + STEP_WINDOW + 1)
          reached[d][CASE_AFTER]++;
        if (!frame_held[n] && first_cycle[n] >= 0 && hand_cycle[n] >= step && hand_cycle[n] <= step + STEP_WINDOW)
          reached[d][CASE_PLAIN]++;
      end
    end
    if (step_owed.size() != step_cycle.size()) begin
      $display("ERROR %0d steps seen by the launch model, %0d made", step_owed.size(), step_cycle.size());
      errors++;
    end
    foreach (step_owed[k]) begin
      automatic int d = int'(step_delta[k] < 0);
      automatic longint size = (step_delta[k] < 0) ? -step_delta[k] : step_delta[k];
      if (step_owed[k] == 2) reached[d][CASE_OWED]++;
      if (step_owed[k] == 2 && step_cross[k]) reached[d][CASE_CROSS]++;
      if (step_owed[k] == 2 && size >= (longint'(1) <<< 32)) reached[d][CASE_LARGE]++;
    end
    for (int c = 0; c < CASES; c++) begin
      $display("forward %0d, backward %0d: %s", reached[0][c], reached[1][c], case_name[c]);
      if (reached[0][c] == 0 || reached[1][c] == 0) begin
        $display("ERROR case not reached in both directions: %s", case_name[c]);
        errors++;
      end
    end
    if (phases != PHASES || step_cycle.size() != STEP_COUNT || planned != sent) begin
      $display("ERROR %0d of %0d phases, %0d of %0d steps, %0d of %0d frames planned", phases, PHASES,
               step_cycle.size(), STEP_COUNT, planned, sent);
      errors++;
    end
    if (step_drops != step_lost || step_lost == 0) begin
      $display("ERROR %0d frames discarded by steps, %0d counted on step_drop", step_lost, step_drops);
      errors++;
    end
    if (launches != launched_held || launch_q.size() != 0) begin
      $display("ERROR %0d launches for %0d held frames started, %0d still waiting", launches, launched_held,
               launch_q.size());
      errors++;
    end
    if (lost != 0 || aborts != 0) begin
      $display("ERROR %0d frames lost, %0d counted as cut off, with no cut-off made", lost, aborts);
      errors++;
    end
    $display("%0d frames in %0d phases, %0d steps, %0d discarded, %0d launches, count from %0d to %0d",
             sent, phases, step_cycle.size(), step_lost, launches, start_ns, time_sched);
  endtask

  // --------------------------------------------------------------------------
  // random run checks
  // --------------------------------------------------------------------------
  task automatic random_checks();
    if (cut_index != CUTS) begin
      $display("ERROR %0d of %0d cut-offs made", cut_index, CUTS);
      errors++;
    end
    if (aborts != lost) begin
      $display("ERROR %0d frames lost, %0d counted as cut off", lost, aborts);
      errors++;
    end
    if (launch_q.size() != 0 || launches < FRAMES / 5) begin
      $display("ERROR %0d launches, %0d still waiting", launches, launch_q.size());
      errors++;
    end
    if (enable_launches == 0) begin
      $display("ERROR no launch came while only the enable was clear");
      errors++;
    end
    if (step_mode) begin
      automatic int drop_context = 0;
      automatic int drop_offer = 0;
      automatic int kept_launched = 0;
      automatic int kept_plain = 0;
      automatic int owed_steps = 0;
      automatic int carried_steps = 0;
      // each frame against the first step after its offer
      for (int n = 0; n < FRAMES; n++) begin
        automatic int step = -1;
        foreach (step_cycle[i]) begin
          if (step < 0 && offer_cycle[n] <= step_cycle[i]) step = step_cycle[i];
        end
        if (step < 0) continue;
        if (step_lost_frame[n]) begin
          if (hand_cycle[n] < step) drop_context++;
          else drop_offer++;
        end else if (frame_held[n] && first_cycle[n] >= 0 && first_cycle[n] < step && launch_cycle[n] > step) begin
          kept_launched++;
        end else if (!frame_held[n] && first_cycle[n] >= step) begin
          kept_plain++;
        end
      end
      $display("%0d steps: %0d held frames discarded in a context, %0d as a waiting offer, %0d launched kept, %0d not held kept",
               step_cycle.size(), drop_context, drop_offer, kept_launched, kept_plain);
      foreach (step_owed[k]) begin
        owed_steps += int'(step_owed[k] != 0);
        carried_steps += int'(step_cross[k]);
      end
      $display("%0d steps with launches owed, %0d of them carrying every one over a 2^32 ns boundary", owed_steps,
               carried_steps);
      if (step_cycle.size() != STEPS) begin
        $display("ERROR %0d of %0d time steps made", step_cycle.size(), STEPS);
        errors++;
      end
      if (step_drops != step_lost) begin
        $display("ERROR %0d frames discarded by steps, %0d counted on step_drop", step_lost, step_drops);
        errors++;
      end
      if (drop_context == 0 || drop_offer == 0 || kept_launched == 0 || kept_plain == 0) begin
        $display("ERROR a step case was never reached");
        errors++;
      end
    end else if (step_drops != 0) begin
      $display("ERROR %0d step drops without a step", step_drops);
      errors++;
    end
    if (de_double_tagged < 5) begin
      $display("ERROR only %0d drop-eligible frames leave with two tags", de_double_tagged);
      errors++;
    end
    $display("%0d frames checked, %0d lost in %0d cut-offs, %0d launches (%0d with the enable clear), %0d errors",
             checked, lost, cut_index, launches, enable_launches, errors);
    $display("%0d drop-eligible frames with two tags, count from %0d to %0d", de_double_tagged, start_ns,
             time_sched);
  endtask

  initial begin
    step_mode    = $test$plusargs("steps");
    handoff_mode = $test$plusargs("step_handoff");
    void'($value$plusargs("start_ns=%d", start_ns));
    foreach (first_cycle[n]) begin
      first_cycle[n]  = -1;
      launch_cycle[n] = -1;
      hand_cycle[n]   = -1;
      intent[n]       = -1;
    end
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    if (handoff_mode) handoff_run();
    else random_run();
    repeat (20) @(posedge clk);

    // the last held start can lie some way past the last word
    for (int i = 0; i < 1000 && launch_q.size() != 0; i++) @(posedge clk);
    if (credits != LQ_RD_CREDITS) begin
      $display("ERROR credits %0d at the end", credits);
      errors++;
    end
    if (ts_records != started || ts_ptp_cut != 0) begin
      $display("ERROR %0d timestamp records for %0d frames started, %0d with PTP", ts_records, started,
               ts_ptp_cut);
      errors++;
    end
    if (handoff_mode) handoff_checks();
    else random_checks();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

  // Declared last, so the processes above keep their random streams
  always @(posedge clk) begin
    if (rst_n) step_drops <= step_drops + int'(step_drop[0]) + int'(step_drop[1]);
  end

endmodule
