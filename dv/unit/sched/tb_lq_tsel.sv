// ============================================================================
// tb_lq_tsel.sv : selection, fit, hold and wire plan against a model
// ============================================================================

`timescale 1ns / 1ps

module tb_lq_tsel;

  `include "lq_defs.vh"
  `include "lq_regs.vh"
  `include "lq_calendar.vh"
  `include "lq_tb_log.svh"

  localparam int NP = 11;
  localparam int DW = 143;
  localparam int P1G = 0;
  localparam int P10G = 8;
  localparam int PH = 10;

  // ==========================================================================
  // Clock, time and DUT
  // ==========================================================================
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [      63:0] time_sched;
  logic [      31:0] time_mono;
  logic [      31:0] frac;
  logic              time_step;
  logic [      63:0] time_step_delta;
  logic [      87:0] head_valid;
  logic [ 88*DW-1:0] head_rec;
  logic [      87:0] lock;
  logic [      10:0] deq_valid;
  logic [      32:0] deq_class;
  logic [     120:0] deq_desc;
  logic [      10:0] deq_ack;
  logic [      10:0] deq_nak;
  logic [      87:0] win_valid;
  logic [ 88*64-1:0] win_open;
  logic [ 88*64-1:0] win_close;
  logic [      87:0] win_next_valid;
  logic [ 88*64-1:0] win_next_open;
  logic [ 88*64-1:0] win_next_close;
  logic [       9:0] tx_stamp_valid;
  logic [10*110-1:0] tx_stamp;
  logic [       9:0] tx_up;
  logic              cal_run;
  logic [      21:0] mark_held_valid;
  logic [ 22*14-1:0] mark_held_chunk;
  logic [      21:0] mark_open_valid;
  logic [ 22*14-1:0] mark_open_first;
  logic [      10:0] sel_valid;
  logic [      10:0] sel_ready;
  logic [ 11*DW-1:0] sel_rec;
  logic [ 11*64-1:0] sel_start;
  logic [      10:0] sel_hold;
  logic              rb_req;
  logic              rb_wr;
  logic [      11:0] rb_addr;
  logic [      31:0] rb_wdata;
  logic              rb_ack;
  logic              rb_err;
  logic [      31:0] rb_rdata;

  always #1.5015 clk = !clk;

  // A nonzero mono_skip moves the monotonic count ahead in one cycle. It
  // stands for a long idle time, which would take minutes to simulate.
  // mono_ext is the same count without the 32-bit wrap.
  logic   [31:0] mono_skip = '0;
  longint        mono_ext;
  wire    [31:0] mono_step = 32'd3 + 32'(({1'b0, frac} + 33'h00C4CE08) >> 32);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_sched <= 64'd5_000_000_000_000;
      time_mono  <= 32'hFFF0_0000;
      mono_ext   <= 64'h0000_0000_FFF0_0000;
      frac       <= 32'd0;
    end else begin
      {time_sched, frac} <= {time_sched, frac} + {64'd3, 32'h00C4CE08};
      time_mono          <= time_mono + mono_step + mono_skip;
      mono_ext           <= mono_ext + longint'(mono_step) + longint'(mono_skip);
    end
  end

  // the buffer calendar runs from the first cycle after reset
  int slot_ahead;
  assign cal_run = rst_n;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) slot_ahead <= 0;
    else slot_ahead <= (slot_ahead == 41) ? 0 : slot_ahead + 1;
  end

  assign time_step       = 1'b0;
  assign time_step_delta = 64'd0;

  lq_tsel dut (.*);

  function automatic longint now();
    return longint'(time_sched);
  endfunction

  // ==========================================================================
  // Per-kind numbers from the datasheet rules
  // ==========================================================================
  function automatic int kind_of(int p);
    if (p < 8) return 0;
    if (p < 10) return 1;
    return 2;
  endfunction

  // planned occupancy: ceil(bytes x ceil(rate x 2^16) / 2^16)
  function automatic longint occ_plan(int p, int elen);
    longint bytes, k;
    automatic int e = (elen < 60) ? 60 : elen;
    case (kind_of(
        p
    ))
      0: begin
        bytes = e + 24;
        k = 524393;  // ceil(8 ns x 1.0002 x 65536)
      end
      1: begin
        bytes = e + 24 + 3;
        k = 52440;  // ceil(0.8 ns x 1.0002 x 65536)
      end
      default: begin
        bytes = (e + 4 + 31) / 32;  // chunks of ELEN + 4 bytes
        k = 8265802;  // ceil(42 x 3.003003 ns x 65536)
      end
    endcase
    return (bytes * k + 65535) / 65536;
  endfunction

  // ==========================================================================
  // Queue model and dequeue answers
  // ==========================================================================
  typedef struct {
    int desc;
    int arrival;
    int elen;
    int id;
    int inport;
  } frame_t;

  frame_t      queue_q    [NP]  [8][$];
  bit          fresh_frames;
  int          ingress_port;
  int          next_desc  [NP];
  int          next_id;
  real         drop_rate;
  int unsigned drops;
  int unsigned naks;
  int unsigned acks;
  bit          remove_at_choice;
  bit          pop_pending[NP];
  int          pop_class  [NP];
  bit          handed     [int];

  function automatic void push_frame(int p, int c, int elen);
    frame_t f;
    f.desc = next_desc[p];
    f.elen = elen;
    f.id = next_id++;
    f.inport = ingress_port;
    // received long ago, so completely written, unless fresh_frames is set
    f.arrival = int'(time_mono >> 6) - (fresh_frames ? 0 : 4096);
    next_desc[p] = (next_desc[p] + 1) % 2048;
    queue_q[p][c].push_back(f);
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 8; c++) begin
        automatic int q = p * 8 + c;
        automatic logic [DW-1:0] r = '0;
        head_valid[q] = queue_q[p][c].size() > 0;
        if (head_valid[q]) begin
          r[LQ_DREC_ELEN_LSB+:LQ_LEN_W]  = 11'(queue_q[p][c][0].elen);
          r[LQ_DREC_DESC_LSB+:LQ_DESC_W] = 11'(queue_q[p][c][0].desc);
          r[LQ_DREC_CLASS_LSB+:3]        = 3'(c);
          r[LQ_DREC_INPORT_LSB+:4]       = 4'(queue_q[p][c][0].inport);
          r[LQ_DREC_FIRST_LSB+:14]       = 14'(queue_q[p][c][0].id);
          r[LQ_DREC_ARRIVAL_LSB+:24]     = 24'(queue_q[p][c][0].arrival);
          r[LQ_DREC_LEN_LSB+:LQ_LEN_W]   = 11'(queue_q[p][c][0].elen);
        end
        head_rec[q*DW+:DW] = r;
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      deq_ack <= '0;
      deq_nak <= '0;
    end else begin
      for (int p = 0; p < NP; p++) begin
        deq_ack[p] <= 1'b0;
        deq_nak[p] <= 1'b0;
        if (pop_pending[p]) begin
          void'(queue_q[p][pop_class[p]].pop_front());
          pop_pending[p] = 0;
        end
        if (deq_valid[p]) begin
          automatic int c = deq_class[p*3+:3];
          if (queue_q[p][c].size() > 0 && queue_q[p][c][0].desc == deq_desc[p*11+:11]) begin
            deq_ack[p] <= 1'b1;
            pop_pending[p] = 1;
            pop_class[p]   = c;
            acks++;
          end else begin
            deq_nak[p] <= 1'b1;
            naks++;
          end
        end
        // the chosen head removed in the cycle of the choice
        if (p == P10G && remove_at_choice && dut.g_port[P10G].u_port.choose) begin
          void'(queue_q[p][dut.g_port[P10G].u_port.pick].pop_front());
          remove_at_choice = 0;
          drops++;
        end
        // residence removal of unlocked heads
        for (int c = 0; c < 8; c++) begin
          if (!lock[p*8+c] && !(pop_pending[p] && pop_class[p] == c) && queue_q[p][c].size() > 0 &&
              drop_rate > 0.0 && ($urandom_range(
                  0, 999999
              ) < int'(drop_rate * 1000000.0))) begin
            void'(queue_q[p][c].pop_front());
            drops++;
          end
        end
      end
    end
  end

  // departures of shaped queues, monotonic count during the answer cycle
  bit     shaped      [NP] [8];
  longint departs     [ $];
  int     depart_class[ $];
  longint arrivals    [ $];

  always @(posedge clk) begin
    if (rst_n && deq_ack[P10G] && shaped[P10G][deq_class[P10G*3+:3]]) begin
      departs.push_back(mono_ext);
      depart_class.push_back(deq_class[P10G*3+:3]);
    end
  end

  // ==========================================================================
  // Window model: pregenerated windows per queue
  // ==========================================================================
  typedef struct {
    longint open;
    longint close;
  } window_t;

  window_t windows    [NP][8] [$];
  int      short_gaps [4] = '{1, 10, 100, 300};
  bit      always_open[NP][8];

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 8; c++) begin
        automatic int q = p * 8 + c;
        while (windows[p][c].size() > 0 && windows[p][c][0].close <= now())
        void'(windows[p][c].pop_front());
        if (always_open[p][c]) begin
          win_valid[q] = 1'b1;
          win_open[q*64+:64] = 64'(now() - 3);
          win_close[q*64+:64] = 64'(now() + 32768);
        end else if (windows[p][c].size() > 0) begin
          win_valid[q] = 1'b1;
          win_open[q*64+:64] = 64'(windows[p][c][0].open);
          win_close[q*64+:64] = 64'(windows[p][c][0].close);
        end else begin
          win_valid[q] = 1'b0;
          win_open[q*64+:64] = '0;
          win_close[q*64+:64] = '0;
        end
        if (!always_open[p][c] && windows[p][c].size() > 1) begin
          win_next_valid[q] = 1'b1;
          win_next_open[q*64+:64] = 64'(windows[p][c][1].open);
          win_next_close[q*64+:64] = 64'(windows[p][c][1].close);
        end else begin
          win_next_valid[q] = 1'b0;
          win_next_open[q*64+:64] = '0;
          win_next_close[q*64+:64] = '0;
        end
      end
    end
  end

  // The window of a queue holding time t, as the gate would have shown it
  function automatic bit window_at(int p, int c, longint t, output longint o, output longint e);
    if (always_open[p][c]) begin
      o = t - 1;
      e = t + 1000000000;
      return 1;
    end
    for (int i = 0; i < windows[p][c].size(); i++) begin
      if (windows[p][c][i].open <= t && t < windows[p][c][i].close) begin
        o = windows[p][c][i].open;
        e = windows[p][c][i].close;
        return 1;
      end
    end
    return 0;
  endfunction

  // ==========================================================================
  // Egress and MAC model with stamps
  // ==========================================================================
  typedef struct {
    int     p;
    int     c;
    int     elen;
    int     id;
    longint start;
    longint stop;
    longint start_ps;
    longint stop_ps;
    longint wire_ps;
    longint sfd;
    longint stamp;
    longint ready;
    longint planned;
    bit     hold;
  } wire_t;

  longint      wire_free_ps[NP];
  int          ppm        [NP];
  longint      extra_delay[NP];
  int          staged     [NP];
  wire_t       on_wire    [NP] [$];
  wire_t       sent       [ $];
  int unsigned holds;
  int unsigned stamps;

  // Wire time in ps. Start and end are kept in ps, so that a train on a
  // drifting clock does not gain a rounding step per frame.
  function automatic longint wire_ps(int p, int elen);
    real bytes, rate;
    automatic int e = (elen < 60) ? 60 : elen;
    case (kind_of(
        p
    ))
      0: begin
        bytes = e + 24;
        rate  = 8000.0;
      end
      default: begin
        bytes = e + 24 + $urandom_range(0, 3);
        rate  = 800.0;
      end
    endcase
    return longint'($ceil(bytes * rate * (1.0 + ppm[p] * 1.0e-6)));
  endfunction

  // Host stream in ps of the count, one core cycle being 3,003.003 ps. The
  // egress reads one chunk per calendar turn of 42 cycles, the stored frame
  // is taken 4 bytes longer than ELEN (a tag removal), and each chunk's
  // first beat leaves a turn after the one before. The stream ends with
  // the last chunk's beats, at least 8 in all, one per cycle. The next
  // frame's first chunk is read a turn after this frame's last one.
  localparam real HOST_CYCLE_PS = 3003.003003;

  function automatic int host_chunks(int elen);
    return (elen + 4 + 31) / 32;
  endfunction

  function automatic longint host_stream_ps(int elen);
    automatic int chunks = host_chunks(elen);
    automatic int beats = (elen < 60) ? 8 : (elen + 7) / 8;
    automatic int tail = beats - 4 * (chunks - 1);
    if (tail < 1) tail = 1;
    return longint'($ceil(((chunks - 1) * 42 + tail) * HOST_CYCLE_PS));
  endfunction

  function automatic longint host_turns_ps(int elen);
    return longint'($ceil(host_chunks(elen) * 42 * HOST_CYCLE_PS));
  endfunction

  // Egress model: a frame handed off in cycle h is read in the port's first
  // read slot from cycle h+3 on (slot_ahead names the slot three cycles on),
  // its first word is in the transmit FIFO two cycles after the slot, and
  // the MAC reaches the launch-equivalent point 2 to 11 ns (1G), 44 to 56
  // ns (10G) or 0 to 6 ns (host) later.
  function automatic int read_dist(int p, int from);
    for (int k = 0; k < 42; k++) begin
      automatic int slot = (from + k) % 42;
      if (LQ_CAL_TABLE[slot*LQ_CAL_W+LQ_CAL_WRITE_BIT] == 1'b0 && LQ_CAL_TABLE[slot*LQ_CAL_W+:4] == p) return k;
    end
    return 42;
  endfunction

  function automatic longint present_ns(int p);
    automatic int d = read_dist(p, slot_ahead);
    automatic longint first = now() + longint'($ceil((5 + d) * 3.003));
    case (kind_of(
        p
    ))
      0: return first + $urandom_range(2, 11);
      1: return first + $urandom_range(44, 56);
      default: return first + $urandom_range(0, 6);
    endcase
  endfunction

  // The stamp, a whole ns, lies 77 to 94 ns (1G) or 28 to 44 ns (10G) after
  // the real start: the launch to SFD latency with the port clock phase, and
  // the stamp's own 3 ns either way. A nonzero stamp_fixed gives every stamp
  // of the port that delay, rounded down.
  longint stamp_fixed[NP];

  function automatic longint stamp_at(int p, longint start_ps);
    automatic longint lo = (kind_of(p) == 0) ? 77 : 28;
    automatic longint hi = (kind_of(p) == 0) ? 94 : 44;
    if (stamp_fixed[p] != 0) return (start_ps + stamp_fixed[p] * 1000) / 1000;
    lo = (start_ps + lo * 1000 + 999) / 1000;
    hi = (start_ps + hi * 1000) / 1000;
    return lo + $urandom_range(0, int'(hi - lo));
  endfunction

  function automatic longint pre_ns(int p);
    automatic real pre_rate = (kind_of(p) == 0) ? 8.0 : 0.8;
    return longint'(8.0 * pre_rate * (1.0 + ppm[p] * 1.0e-6));
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NP; p++) begin
        if (sel_valid[p] && sel_ready[p]) begin
          wire_t w;
          automatic logic [DW-1:0] r = sel_rec[p*DW+:DW];
          longint present, o, e;
          w.p    = p;
          w.c    = r[LQ_DREC_CLASS_LSB+:3];
          w.elen = r[LQ_DREC_ELEN_LSB+:LQ_LEN_W];
          w.id   = r[LQ_DREC_FIRST_LSB+:14];
          w.hold = sel_hold[p];
          w.planned = longint'(sel_start[p*64+:64]);
          void'(lq_tb_log::check(
              !handed.exists(w.id), "handoff", $sformatf("frame %0d handed twice", w.id)
          ));
          handed[w.id] = 1;
          present = present_ns(p);
          // the plan never starts a frame before the egress can present it,
          // give or take the 1 ns resolution of the count
          void'(lq_tb_log::check(
              present <= w.planned + 1,
              "presentation",
              $sformatf(
                  "port %0d frame presented %0d ns after its planned start", p, present - w.planned)
          ));
          present += extra_delay[p];
          w.ready = present;
          if (w.hold) begin
            holds++;
            present = longint'(sel_start[p*64+:64]) > present ? longint'(sel_start[p*64+:64]) : present;
          end
          w.start_ps = (present * 1000 > wire_free_ps[p]) ? present * 1000 : wire_free_ps[p];
          w.wire_ps = (p == PH) ? host_stream_ps(w.elen) : wire_ps(p, w.elen);
          w.stop_ps = w.start_ps + w.wire_ps;
          w.start = (w.start_ps + 999) / 1000;
          w.stop = (w.stop_ps + 999) / 1000;
          w.sfd = w.start + pre_ns(p);
          w.stamp = stamp_at(p, w.start_ps);
          wire_free_ps[p] = (p == PH) ? w.start_ps + host_turns_ps(w.elen) : w.stop_ps;
          // no byte outside the window, nothing overruns the close
          if (lq_tb_log::check(
                  window_at(
                      p, w.c, w.start, o, e
                  ),
                  "wire",
                  $sformatf(
                      "port %0d class %0d frame starts at %0d outside any window", p, w.c, w.start)
              ))
            void'(lq_tb_log::check(
                w.stop <= e,
                "wire",
                $sformatf(
                    "port %0d class %0d frame [%0d, %0d) overruns close %0d",
                    p,
                    w.c,
                    w.start,
                    w.stop,
                    e)
            ));
          on_wire[p].push_back(w);
          sent.push_back(w);
        end
      end
    end
  end

  // ==========================================================================
  // Wire-free time after each stamp
  // ==========================================================================
  // While replay_check is set for a port, the end that the port replays for
  // each stamped frame must lie from the frame's real end to the stamp's
  // spread plus the occupancy's margin over that frame's wire later. The
  // wire-free time after the replay must not lie before the real end of any
  // frame handed to the wire. At replay_check 1 the stamp pairing must hold
  // throughout. At 2 a lost pairing, which two stamps close together cause,
  // drops the stamps seen so far, because the port drops them too.
  typedef struct {
    bit     first;
    bit     last;
    longint w_end;
    bit     resync;
  } replay_t;

  int      replay_check[NP];
  int      pairings_lost;
  wire_t   stamped     [NP][$];
  replay_t replay_now  [NP];
  int      replays;

  function automatic replay_t replay_sample(logic [1:0] state, logic keep, logic [2:0] index,
                                            logic [2:0] write, logic [63:0] w_end, logic resync);
    replay_t r;
    r.first  = (state == 2'd1) && keep;
    r.last   = (state == 2'd1) && (index == write);
    r.w_end  = longint'(w_end);
    r.resync = resync;
    return r;
  endfunction

  always @(posedge clk) begin
    replay_now[P1G] <= replay_sample(
        dut.g_port[P1G].u_port.w_state_q, dut.g_port[P1G].u_port.w_keep_q,
        dut.g_port[P1G].u_port.w_idx_q, dut.g_port[P1G].u_port.fifo_wr_q,
        dut.g_port[P1G].u_port.w_end_q, dut.g_port[P1G].u_port.resync_q);
    replay_now[P10G] <= replay_sample(
        dut.g_port[P10G].u_port.w_state_q, dut.g_port[P10G].u_port.w_keep_q,
        dut.g_port[P10G].u_port.w_idx_q, dut.g_port[P10G].u_port.fifo_wr_q,
        dut.g_port[P10G].u_port.w_end_q, dut.g_port[P10G].u_port.resync_q);
  end

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      automatic replay_t r = replay_now[p];
      if (replay_check[p] == 0) continue;
      if (r.resync && replay_check[p] == 2) begin
        if (stamped[p].size() > 0) pairings_lost++;
        stamped[p].delete();
        continue;
      end
      void'(lq_tb_log::check(!r.resync, "replay", $sformatf("port %0d lost the stamp pairing", p)));
      if (r.first && lq_tb_log::check(stamped[p].size() > 0, "replay",
                                      $sformatf("port %0d replayed without a stamp", p))) begin
        automatic wire_t  w      = stamped[p].pop_front();
        automatic longint spread = (kind_of(p) == 0) ? 17000 : 16000;
        automatic longint margin = occ_plan(p, w.elen) * 1000 - w.wire_ps;
        replays++;
        void'(lq_tb_log::check(
            r.w_end * 1000 >= w.stop_ps && r.w_end * 1000 <= w.stop_ps + spread + margin, "replay",
            $sformatf("port %0d frame %0d: replayed end %0d ps, real end %0d ps, allowed %0d ps later",
                      p, w.id, r.w_end * 1000, w.stop_ps, spread + margin)));
      end
      if (r.last)
        void'(lq_tb_log::check(
            r.w_end * 1000 >= wire_free_ps[p], "replay",
            $sformatf("port %0d wire-free time %0d ps after a replay, wire busy until %0d ps",
                      p, r.w_end * 1000, wire_free_ps[p])));
    end
  end

  // SFD stamps, two cycles after the stamp point
  always @(posedge clk) begin
    tx_stamp_valid <= '0;
    if (rst_n) begin
      for (int p = 0; p < 10; p++) begin
        if (on_wire[p].size() > 0 && on_wire[p][0].stamp + 6 <= now()) begin
          automatic wire_t w = on_wire[p].pop_front();
          tx_stamp_valid[p] <= 1'b1;
          tx_stamp[p*110+:110] <= '0;
          tx_stamp[p*110+LQ_STAMP_MONO_LSB+:32] <= time_mono - 32'(now() - w.stamp);
          if (replay_check[p] != 0) stamped[p].push_back(w);
          stamps++;
        end
      end
      on_wire[PH].delete();
    end
  end

  always @(negedge clk) begin
    for (int p = 0; p < NP; p++) begin
      automatic int busy = 0;
      for (int i = 0; i < on_wire[p].size(); i++)
        if (on_wire[p][i].sfd + 6 > now() && on_wire[p][i].start > now() - 400) busy++;
      sel_ready[p] = busy < 2;
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic rb_access(input bit wr, input int addr, input logic [31:0] wdata,
                           output logic [31:0] rdata, output bit err);
    @(posedge clk);
    rb_req   <= 1'b1;
    rb_wr    <= wr;
    rb_addr  <= 12'(addr);
    rb_wdata <= wdata;
    @(posedge clk);
    rb_req <= 1'b0;
    while (!rb_ack) @(posedge clk);
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================
  task automatic run_ns(longint ns);
    automatic longint stop_at = now() + ns;
    while (now() < stop_at) @(posedge clk);
  endtask

  function automatic void clear_all();
    for (int p = 0; p < NP; p++) begin
      for (int c = 0; c < 8; c++) begin
        queue_q[p][c].delete();
        windows[p][c].delete();
        always_open[p][c] = 0;
      end
    end
  endfunction

  // ==========================================================================
  // Shaper model
  // ==========================================================================
  task automatic shaper_setup(int c, longint ta, longint tp, longint m);
    logic [31:0] data;
    bit err;
    rb_access(1, P10G * 256 + 16 + 16 * c + 0, 32'(ta), data, err);
    rb_access(1, P10G * 256 + 16 + 16 * c + 4, 32'(tp), data, err);
    rb_access(1, P10G * 256 + 16 + 16 * c + 8, 32'(m), data, err);
    rb_access(1, P10G * 256 + 0, 32'(1 << c), data, err);
  endtask

  task automatic mono_jump(longint ns);
    @(negedge clk);
    mono_skip = 32'(ns);
    @(negedge clk);
    mono_skip = '0;
  endtask

  // Due times of the recorded departures from the dual bucket in unbounded
  // time, all frames of lbytes. Departures after change_at use the second
  // set of values. Every departure must come at least 6 ns after its due
  // time. Where the due time lies more than free_ns after the previous
  // departure and after the frame's arrival, nothing but the shaper holds
  // the frame, and it must leave within 85 ns of it. Returns the number of
  // such departures.
  function automatic int shaper_model(string name, longint ta, longint tp, longint m,
                                      longint lbytes, longint free_ns,
                                      longint change_at = 64'h7FFF_FFFF_FFFF_FFFF,
                                      longint ta_new = 0, longint tp_new = 0, longint m_new = 0);
    longint level_max = (longint'(1) << 47) - 1;
    longint xa = 0;
    longint xp = 0;
    longint due = 0;
    longint last = 0;
    longint t, wait_u, a, p, b;
    int held = 0;

    foreach (departs[i]) begin
      t = departs[i];
      a = (t > change_at) ? ta_new : ta;
      p = (t > change_at) ? tp_new : tp;
      b = (t > change_at) ? m_new : m;
      b = ((b > 65535) ? 65535 : b) * ((a > p) ? a - p : 0);

      if (i > 0) begin
        void'(lq_tb_log::check(
            t >= due + 6, name, $sformatf("departure %0d at %0d, before its due %0d + 6", i, t, due)
        ));
        if (due > last + free_ns && i < arrivals.size() && due > arrivals[i]) begin
          held++;
          void'(lq_tb_log::check(
              t <= due + 85, name, $sformatf("departure %0d at %0d, due %0d", i, t, due)
          ));
        end
        xa = (xa > (t - last) * 65536) ? xa - (t - last) * 65536 : 0;
        xp = (xp > (t - last) * 65536) ? xp - (t - last) * 65536 : 0;
      end

      xa = xa + lbytes * a;
      xp = xp + lbytes * p;
      if (xa > level_max) xa = level_max;
      if (xp > level_max) xp = level_max;

      wait_u = xp;
      if (xa - b > wait_u) wait_u = xa - b;
      due  = t + (wait_u + 65535) / 65536;
      last = t;
    end
    return held;
  endfunction

  function automatic int sent_index(int id);
    foreach (sent[i]) if (sent[i].id == id) return i;
    return -1;
  endfunction

  // A head still being written: the first chunk of the frame as a held
  // number (1G and host egress) or an open mark (10G egress) of the first
  // write engine entry of its ingress port
  function automatic void mark_pending(int id, bit held, bit open, int port = 0);
    mark_held_valid[2*port]          = held;
    mark_held_chunk[2*port*14+:14]   = 14'(id);
    mark_open_valid[2*port]          = open;
    mark_open_first[2*port*14+:14]   = 14'(id);
  endfunction

  function automatic void mark_clear();
    mark_held_valid = '0;
    mark_open_valid = '0;
  endfunction

  // Frames of class 0 sent between the mark's clear at index from and the
  // frame id, or -1 when id was never sent
  function automatic int sent_before(int id, int from);
    automatic int i = sent_index(id);
    if (i < 0) return -1;
    return (i > from) ? i - from : 0;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================
  initial begin
    logic [31:0] data;
    bit err;
    int seed;
    int id;
    longint t0, o, occ;
    int count;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rb_req = 0;
    rb_wr = 0;
    rb_addr = 0;
    rb_wdata = 0;
    tx_up = '1;
    mark_held_valid = '0;
    mark_held_chunk = '0;
    mark_open_valid = '0;
    mark_open_first = '0;
    drop_rate = 0.0;
    for (int p = 0; p < NP; p++) begin
      extra_delay[p] = 0;
      ppm[p] = 0;
    end
    clear_all();
    repeat (5) @(posedge clk);
    rst_n = 1;
    repeat (20) @(posedge clk);

    // ------------------------------------------------------------------------
    // Registers
    // ------------------------------------------------------------------------
    rb_access(0, P10G * 256 + LQ_TSEL_LEAD, 0, data, err);
    void'(lq_tb_log::check(!err && data == 2000, "rb", $sformatf("LEAD reset %0d", data)));
    rb_access(1, P10G * 256 + LQ_TSEL_LEAD, 1500, data, err);
    rb_access(0, P10G * 256 + LQ_TSEL_LEAD, 0, data, err);
    void'(lq_tb_log::check(!err && data == 1500, "rb", "LEAD write"));
    rb_access(1, P10G * 256 + LQ_TSEL_LEAD, 2000, data, err);
    rb_access(0, 11 * 256, 0, data, err);
    void'(lq_tb_log::check(err, "rb", "unmapped port without error"));
    rb_access(0, P1G * 256 + 12'h0FC, 0, data, err);
    void'(lq_tb_log::check(err, "rb", "unmapped offset without error"));

    // ------------------------------------------------------------------------
    // Strict priority: every class loaded, every window open
    // ------------------------------------------------------------------------
    for (int c = 0; c < 8; c++) begin
      always_open[P10G][c] = 1;
      for (int n = 0; n < 4; n++) push_frame(P10G, c, $urandom_range(60, 300));
    end
    sent.delete();
    run_ns(20000);
    void'(lq_tb_log::check(
        sent.size() == 32, "priority", $sformatf("%0d of 32 frames sent", sent.size())
    ));
    for (int i = 1; i < sent.size(); i++)
    void'(lq_tb_log::check(
        sent[i].c <= sent[i-1].c,
        "priority",
        $sformatf(
            "class %0d sent after class %0d", sent[i].c, sent[i-1].c)
    ));
    clear_all();
    run_ns(5000);

    // ------------------------------------------------------------------------
    // Line rate: back-to-back 10G best effort, none held
    // ------------------------------------------------------------------------
    always_open[P10G][0] = 1;
    for (int n = 0; n < 300; n++) push_frame(P10G, 0, 60);
    sent.delete();
    holds = 0;
    run_ns(40000);
    void'(lq_tb_log::check(
        sent.size() == 300 && holds == 0,
        "rate",
        $sformatf(
            "%0d sent, %0d held", sent.size(), holds)
    ));
    count = 0;
    for (int i = 1; i < sent.size(); i++) if (sent[i].start > sent[i-1].stop) count++;
    void'(lq_tb_log::check(
        count <= 1, "rate", $sformatf("%0d idle gaps between back-to-back frames", count)
    ));
    clear_all();
    run_ns(5000);

    // ------------------------------------------------------------------------
    // Exact fill: a held frame fits exactly, one ns less refuses it
    // ------------------------------------------------------------------------
    for (int k = 0; k < 2; k++) begin
      for (int pi = 0; pi < 3; pi++) begin
        automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
        automatic int elen = $urandom_range(60, 1500);
        run_ns(3000);
        sent.delete();
        t0  = now() + 1200;
        occ = occ_plan(p, elen);
        windows[p][7].push_back('{t0, t0 + occ - ((k == 1) ? 1 : 0)});
        push_frame(p, 7, elen);
        id = queue_q[p][7][0].id;
        run_ns(1200 + occ + 500);
        if (k == 0) begin
          automatic int i = sent_index(id);
          if (lq_tb_log::check(
                  i >= 0,
                  "fill",
                  $sformatf(
                      "port %0d exactly fitting frame (%0d ns) not sent", p, occ)
              )) begin
            void'(lq_tb_log::check(
                sent[i].hold && sent[i].start == t0,
                "hold",
                $sformatf(
                    "port %0d held start %0d, open %0d", p, sent[i].start, t0)
            ));
          end
        end else begin
          void'(lq_tb_log::check(sent_index(id) < 0, "fill",
                                 $sformatf("port %0d frame 1 ns too long was sent", p)));
        end
        clear_all();
      end
    end

    // ------------------------------------------------------------------------
    // Host stream: a window of the occupancy holds a frame, one a calendar
    // turn (126 ns) shorter refuses it, and two frames held for one window
    // of both occupancies follow one another
    // ------------------------------------------------------------------------
    for (int k = 0; k < 2; k++) begin
      automatic int elen = (k == 0) ? 1000 : $urandom_range(60, 1500);
      for (int shorter = 0; shorter < 2; shorter++) begin
        run_ns(3000);
        sent.delete();
        t0  = now() + 1200;
        occ = occ_plan(PH, elen);
        windows[PH][7].push_back('{t0, t0 + occ - ((shorter == 1) ? 126 : 0)});
        push_frame(PH, 7, elen);
        id = queue_q[PH][7][0].id;
        run_ns(1200 + occ + 500);
        if (shorter == 0) begin
          if (lq_tb_log::check(sent_index(id) >= 0, "host fill",
                               $sformatf("%0d-byte frame in a window of its occupancy (%0d ns) not sent",
                                         elen, occ)))
            void'(lq_tb_log::check(
                sent[sent_index(id)].hold && sent[sent_index(id)].start == t0, "host fill",
                $sformatf("%0d-byte frame: hold %0d, start %0d, open %0d", elen,
                          sent[sent_index(id)].hold, sent[sent_index(id)].start, t0)));
        end else begin
          void'(lq_tb_log::check(sent_index(id) < 0, "host fill",
                                 $sformatf("%0d-byte frame sent in a window of %0d ns", elen, occ - 126)));
        end
        clear_all();
      end
    end

    begin
      automatic int elen_a = $urandom_range(60, 1500);
      automatic int elen_b = $urandom_range(60, 1500);
      run_ns(3000);
      sent.delete();
      t0 = now() + 1500;
      windows[PH][7].push_back('{t0, t0 + occ_plan(PH, elen_a) + occ_plan(PH, elen_b)});
      push_frame(PH, 7, elen_a);
      push_frame(PH, 7, elen_b);
      run_ns(t0 - now() + occ_plan(PH, elen_a) + occ_plan(PH, elen_b) + 500);
      if (lq_tb_log::check(sent.size() == 2, "host train",
                           $sformatf("%0d of 2 frames (%0d, %0d bytes) sent", sent.size(), elen_a, elen_b)))
        void'(lq_tb_log::check(
            sent[0].hold && sent[1].hold && sent[0].planned == t0 &&
            sent[1].planned == t0 + occ_plan(PH, elen_a), "host train",
            $sformatf("holds %0d %0d, planned %0d and %0d, open %0d, first occupancy %0d ns",
                      sent[0].hold, sent[1].hold, sent[0].planned, sent[1].planned, t0,
                      occ_plan(PH, elen_a))));
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Short closed gap: the head does not fit the rest of the open window,
    // so it waits for the next one, which opens 1 to 300 ns after the close
    // and must be met exactly
    // ------------------------------------------------------------------------
    foreach (short_gaps[g]) begin
      for (int pi = 0; pi < 3; pi++) begin
        automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
        automatic int elen = (p == P1G) ? 100 : 1500;
        automatic longint close_a;
        run_ns(3000);
        sent.delete();
        close_a = now() + 400;
        t0 = close_a + short_gaps[g];
        windows[p][6].push_back('{now() - 50, close_a});
        windows[p][6].push_back('{t0, t0 + occ_plan(p, elen) + 20});
        push_frame(p, 6, elen);
        id = queue_q[p][6][0].id;
        run_ns(t0 - now() + occ_plan(p, elen) + 500);
        if (lq_tb_log::check(
                sent_index(id) >= 0,
                "gap",
                $sformatf("port %0d frame after a %0d ns gap not sent", p, short_gaps[g])
            ))
          void'(lq_tb_log::check(
              sent[sent_index(id)].hold && sent[sent_index(id)].start == t0,
              "gap",
              $sformatf(
                  "port %0d gap %0d ns: start %0d, open %0d, hold %0d",
                  p,
                  short_gaps[g],
                  sent[sent_index(id)].start,
                  t0,
                  sent[sent_index(id)].hold
              )
          ));
        clear_all();
      end
    end

    // ------------------------------------------------------------------------
    // Hold rule: a window open now is not held, one opening after the
    // presentation time is held until exactly its open
    // ------------------------------------------------------------------------
    run_ns(3000);
    sent.delete();
    windows[P1G][5].push_back('{now() - 100, now() + 50000});
    push_frame(P1G, 5, 100);
    id = queue_q[P1G][5][0].id;
    run_ns(2000);
    if (lq_tb_log::check(sent_index(id) >= 0, "hold", "open-window frame not sent"))
      void'(lq_tb_log::check(
          !sent[sent_index(id)].hold, "hold", "frame held although its window is open"
      ));
    clear_all();

    // ------------------------------------------------------------------------
    // Hold boundary: windows opening 20 to 380 ns after the frame arrives, on
    // every calendar phase in turn. No frame may start before its window,
    // and a held frame starts exactly at its open.
    // ------------------------------------------------------------------------
    count = 0;
    for (int pi = 0; pi < 3; pi++) begin
      automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
      for (int x = 20; x <= 380; x += 9) begin
        run_ns(1500 + $urandom_range(0, 126));
        sent.delete();
        t0 = now() + x;
        windows[p][4].push_back('{t0, t0 + 4000});
        push_frame(p, 4, 60);
        id = queue_q[p][4][0].id;
        run_ns(x + 1500);
        if (lq_tb_log::check(sent_index(id) >= 0, "boundary", $sformatf("port %0d frame for +%0d ns not sent", p, x)))
        begin
          automatic wire_t w = sent[sent_index(id)];
          count += w.hold;
          void'(lq_tb_log::check(!w.hold || w.start == ((w.ready > t0) ? w.ready : t0), "boundary",
                                 $sformatf("port %0d held frame starts at %0d, open %0d, ready %0d", p, w.start,
                                           t0, w.ready)));
        end
        clear_all();
      end
    end
    void'(lq_tb_log::check(count > 20 && count < 120, "coverage", $sformatf("%0d of 123 boundary frames held", count)));

    // ------------------------------------------------------------------------
    // Held behind a busy wire
    // ------------------------------------------------------------------------
    // A class 7 window opens halfway through a 1500-byte class 0 frame, and
    // two class 7 frames are held for it. Each must be planned from the end
    // of the frame before it, not from the open, or both launch together.
    run_ns(3000);
    sent.delete();
    always_open[P1G][0] = 1;
    push_frame(P1G, 0, 1500);
    while (sent.size() == 0) @(posedge clk);
    always_open[P1G][0] = 0;
    t0 = sent[0].start + 6000;
    windows[P1G][7].push_back('{t0, t0 + 12000});
    push_frame(P1G, 7, 100);
    push_frame(P1G, 7, 100);
    run_ns(t0 - now() + 9000);
    if (lq_tb_log::check(
            sent.size() == 3, "busy hold", $sformatf("%0d of 3 frames sent", sent.size())
        )) begin
      for (int i = 1; i < 3; i++) begin
        void'(lq_tb_log::check(
            sent[i].hold && sent[i].planned >= sent[i-1].stop && sent[i].planned <= sent[i-1].stop + 40,
            "busy hold",
            $sformatf(
                "frame %0d: hold %0d, start %0d planned, previous frame ends at %0d, open %0d",
                i,
                sent[i].hold,
                sent[i].planned,
                sent[i-1].stop,
                t0
            )
        ));
      end
    end
    clear_all();

    // ------------------------------------------------------------------------
    // Held behind a held frame just received
    // ------------------------------------------------------------------------
    // Two 1500-byte class 7 frames on the 10G port are held for one window,
    // the first still open in its write engine at the choice. It launches at
    // the open all the same, and the second must be planned from its end,
    // not from its end plus the write wait.
    run_ns(3000);
    sent.delete();
    t0 = now() + 1500;
    occ = occ_plan(P10G, 1500);
    windows[P10G][7].push_back('{t0, t0 + 2 * occ + 2000});
    fresh_frames = 1;
    push_frame(P10G, 7, 1500);
    fresh_frames = 0;
    mark_pending(queue_q[P10G][7][0].id, 0, 1);
    push_frame(P10G, 7, 1500);
    run_ns(t0 - now() + 2 * occ + 1000);
    mark_clear();
    if (lq_tb_log::check(
            sent.size() == 2, "fresh hold", $sformatf("%0d of 2 frames sent", sent.size())
        )) begin
      void'(lq_tb_log::check(
          sent[0].hold && sent[0].planned == t0,
          "fresh hold",
          $sformatf("first frame: hold %0d, start %0d planned, open %0d", sent[0].hold, sent[0].planned, t0)
      ));
      void'(lq_tb_log::check(
          sent[1].hold && sent[1].planned >= sent[0].stop && sent[1].planned <= sent[0].stop + 40,
          "fresh hold",
          $sformatf(
              "second frame: hold %0d, start %0d planned, first frame ends at %0d",
              sent[1].hold,
              sent[1].planned,
              sent[0].stop
          )
      ));
    end
    clear_all();

    // ------------------------------------------------------------------------
    // Wire-free re-anchor, late wire: the first frame starts 4 us after its
    // plan, and a class 7 window opening 1 us into it must be refused once
    // the stamp is in (the look-ahead is cut to 400 ns so that the choice
    // comes after the stamp)
    // ------------------------------------------------------------------------
    rb_access(1, P1G * 256 + LQ_TSEL_LEAD, 400, data, err);
    run_ns(3000);
    sent.delete();
    always_open[P1G][0] = 1;
    extra_delay[P1G] = 4000;
    push_frame(P1G, 0, 200);
    while (sent.size() == 0) @(posedge clk);
    extra_delay[P1G] = 0;
    always_open[P1G][0] = 0;
    t0 = sent[0].start + 1000;
    windows[P1G][7].push_back('{t0, t0 + occ_plan(P1G, 100) + 100});
    push_frame(P1G, 7, 100);
    id = queue_q[P1G][7][0].id;
    run_ns(t0 - now() + 3000);
    void'(lq_tb_log::check(sent_index(id) < 0, "anchor", "frame planned on a busy wire was sent"));
    rb_access(1, P1G * 256 + LQ_TSEL_LEAD, 2000, data, err);
    clear_all();

    // ------------------------------------------------------------------------
    // Re-anchor, early wire: presented 250 ns before the planned time, so a
    // window that the plan alone would refuse is used after the stamp
    // ------------------------------------------------------------------------
    run_ns(3000);
    sent.delete();
    always_open[P1G][0] = 1;
    push_frame(P1G, 0, 1500);
    run_ns(100);
    always_open[P1G][0] = 0;
    begin
      wire_t w;
      longint plan_end, real_end;
      while (sent.size() == 0) @(posedge clk);
      w = sent[0];
      real_end = w.stamp - 77 + occ_plan(P1G, 1500);
      plan_end = real_end + 250;
      // window between the anchored end and the planned end
      windows[P1G][7].push_back('{real_end + 1, real_end + 1 + occ_plan(P1G, 80)});
      push_frame(P1G, 7, 80);
      id = queue_q[P1G][7][0].id;
      run_ns(real_end + 3000 - now());
      void'(lq_tb_log::check(
          sent_index(
              id
          ) >= 0,
          "anchor",
          $sformatf(
              "frame fitting the stamped wire refused (end %0d, plan %0d)", real_end, plan_end)
      ));
    end
    clear_all();

    // ------------------------------------------------------------------------
    // Transmit down: no selection
    // ------------------------------------------------------------------------
    run_ns(3000);
    @(negedge clk);
    tx_up[P1G] = 1'b0;
    always_open[P1G][3] = 1;
    push_frame(P1G, 3, 100);
    sent.delete();
    run_ns(5000);
    void'(lq_tb_log::check(
        sent.size() == 0, "txup", "frame selected while the transmit side is down"
    ));
    @(negedge clk);
    tx_up[P1G] = 1'b1;
    run_ns(3000);
    void'(lq_tb_log::check(
        sent.size() == 1, "txup", "frame not sent after the transmit side came up"
    ));
    clear_all();

    // ------------------------------------------------------------------------
    // Credit shaper: dual bucket in ns x 2^16, checked against its model
    // ------------------------------------------------------------------------
    begin
      longint ta, tp, m, b, xs, xp, tl, due, t, lbytes, prev_t;
      int sustained;
      bit fresh;
      ta = 20 * 65536 + 1234;
      tp = 65536 + 77;
      m  = 300;
      b  = m * (ta - tp);
      rb_access(1, P10G * 256 + 16 + 16 * 2 + 0, 32'(ta), data, err);
      rb_access(1, P10G * 256 + 16 + 16 * 2 + 4, 32'(tp), data, err);
      rb_access(1, P10G * 256 + 16 + 16 * 2 + 8, 32'(m), data, err);
      rb_access(1, P10G * 256 + 0, 32'h4, data, err);
      rb_access(0, P10G * 256 + 16 + 16 * 2 + 0, 0, data, err);
      void'(lq_tb_log::check(!err && data == 32'(ta), "rb", "shaper rate read back"));
      shaped[P10G][2] = 1;
      always_open[P10G][2] = 1;
      departs.delete();
      for (int n = 0; n < 16; n++) push_frame(P10G, 2, 100);
      run_ns(16 * 2600 + 20000);
      void'(lq_tb_log::check(
          departs.size() == 16, "shaper", $sformatf("%0d of 16 shaped frames left", departs.size())
      ));
      fresh  = 1;
      sustained = 0;
      lbytes = 100 + 24;
      due    = 0;
      prev_t = 0;
      foreach (departs[i]) begin
        t = departs[i];
        if (i > 0) begin
          void'(lq_tb_log::check(
              t >= due, "shaper", $sformatf("departure %0d at %0d before its due %0d", i, t, due)
          ));
          // where the shaper alone holds the queue back, it leaves within
          // the selection latency of its due time
          if (due > prev_t + 1000) sustained++;
          if (due > prev_t + 1000)
            void'(lq_tb_log::check(
                t <= due + 30, "shaper", $sformatf("departure %0d at %0d, due %0d", i, t, due)
            ));
        end
        if (fresh) begin
          xs = 0;
          xp = 0;
        end else begin
          xs = (xs > (t - tl) * 65536) ? xs - (t - tl) * 65536 : 0;
          xp = (xp > (t - tl) * 65536) ? xp - (t - tl) * 65536 : 0;
        end
        fresh = 0;
        xs += lbytes * ta;
        xp += lbytes * tp;
        tl = t;
        due = t + (((xs - b > xp) ? xs - b : xp) + 65535) / 65536;
        prev_t = t;
      end
      void'(lq_tb_log::check(
          sustained >= 8,
          "shaper",
          $sformatf(
              "only %0d departures at the sustained rate", sustained)
      ));
      shaped[P10G][2] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Random traffic with residence removals racing the dequeues
    // ------------------------------------------------------------------------
    run_ns(3000);
    drop_rate = 0.002;
    for (int pi = 0; pi < 3; pi++) begin
      automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
      ppm[p] = (p == PH) ? 0 : $urandom_range(0, 400) - 200;
      replay_check[p] = (p == PH) ? 0 : 2;
      stamped[p].delete();
      always_open[p][0] = 1;
      for (int c = 1; c < 8; c++) begin
        automatic longint t = now() + $urandom_range(0, 3000);
        for (int n = 0; n < 40; n++) begin
          automatic longint len = $urandom_range(2000, 20000);
          windows[p][c].push_back('{t, t + len});
          t += len + $urandom_range(500, 10000);
        end
      end
    end
    for (int n = 0; n < 4000; n++) begin
      automatic int pi = $urandom_range(0, 2);
      automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
      automatic int c = $urandom_range(0, 7);
      push_frame(p, c, $urandom_range(60, (p == P10G) ? 1500 : 400));
      if ($urandom_range(0, 3) == 0) @(posedge clk);
      if (n % 200 == 0) run_ns(3000);
    end
    run_ns(300000);
    drop_rate = 0.0;
    replay_check[P1G] = 0;
    replay_check[P10G] = 0;
    $display("acks %0d naks %0d drops %0d stamps %0d holds %0d replays %0d pairings lost %0d", acks,
             naks, drops, stamps, holds, replays, pairings_lost);
    void'(lq_tb_log::check(stamps > 100 && replays > 100, "coverage", "few stamps or replays"));
    clear_all();
    run_ns(3000);

    // A head removed in the cycle of its choice: the dequeue is refused and
    // the port chooses the next head
    begin
      automatic int unsigned naks_before = naks;
      always_open[P10G][0] = 1;
      for (int n = 0; n < 3; n++) push_frame(P10G, 0, 60);
      id = queue_q[P10G][0][1].id;
      sent.delete();
      remove_at_choice = 1;
      run_ns(2000);
      void'(lq_tb_log::check(
          !remove_at_choice && naks == naks_before + 1 && sent.size() == 2 && sent[0].id == id,
          "refusal",
          $sformatf("%0d refusals, %0d of 2 frames sent after a removal at the choice",
                    naks - naks_before, sent.size())));
      remove_at_choice = 0;
    end
    clear_all();
    run_ns(3000);

    // ------------------------------------------------------------------------
    // Shaper: idle across a whole count wrap
    // ------------------------------------------------------------------------
    // Two frames leave a due time 4.96 us ahead. The count then moves ahead
    // by 2^32 ns in four steps, so the modular elapsed time is only the real
    // one. Only the expiry sweep can tell that the level has drained.
    begin
      longint ta, tp, pushed;
      int held;
      ta = 40 * 65536;
      tp = 2 * 65536;
      shaper_setup(3, ta, tp, 0);
      shaped[P10G][3] = 1;
      always_open[P10G][3] = 1;
      departs.delete();
      arrivals.delete();
      for (int n = 0; n < 2; n++) begin
        push_frame(P10G, 3, 100);
        arrivals.push_back(mono_ext);
      end
      run_ns(8000);
      void'(lq_tb_log::check(departs.size() == 2, "shaper_purge", "first pair did not leave"));
      for (int n = 0; n < 4; n++) begin
        mono_jump(longint'(1) << 30);
        repeat (30) @(posedge clk);
      end
      pushed = mono_ext;
      for (int n = 0; n < 2; n++) begin
        push_frame(P10G, 3, 100);
        arrivals.push_back(mono_ext);
      end
      run_ns(8000);
      void'(lq_tb_log::check(
          departs.size() == 4,
          "shaper_purge",
          $sformatf("%0d of 4 frames left", departs.size())
      ));
      if (departs.size() == 4) begin
        void'(lq_tb_log::check(
            departs[2] - pushed < 300,
            "shaper_purge",
            $sformatf("frame after the idle time left %0d ns after its arrival", departs[2] - pushed)
        ));
        held = shaper_model("shaper_purge", ta, tp, 0, 124, 500);
        void'(lq_tb_log::check(held == 2, "shaper_purge", $sformatf("%0d frames held", held)));
      end
      shaped[P10G][3] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Shaper: a burst across the 32-bit wrap of the count
    // ------------------------------------------------------------------------
    begin
      longint ta, tp, m;
      int held;
      ta = 10 * 65536;
      tp = 65536 + 999;
      m  = 200;
      run_ns(1000);
      mono_jump((longint'(1) << 32) - 2500 - longint'(time_mono));
      shaper_setup(4, ta, tp, m);
      shaped[P10G][4] = 1;
      always_open[P10G][4] = 1;
      departs.delete();
      arrivals.delete();
      for (int n = 0; n < 10; n++) begin
        push_frame(P10G, 4, 60);
        arrivals.push_back(mono_ext);
      end
      run_ns(12000);
      void'(lq_tb_log::check(
          departs.size() == 10,
          "shaper_wrap",
          $sformatf("%0d of 10 frames left", departs.size())
      ));
      void'(lq_tb_log::check(
          departs.size() == 10 && departs[0] < (mono_ext & ~64'hFFFF_FFFF) &&
          departs[9] >= (mono_ext & ~64'hFFFF_FFFF),
          "shaper_wrap",
          "the burst does not straddle the wrap"
      ));
      held = shaper_model("shaper_wrap", ta, tp, m, 84, 200);
      void'(lq_tb_log::check(held >= 6, "shaper_wrap", $sformatf("only %0d frames held", held)));
      shaped[P10G][4] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Shaper: average level saturating at 2^31 ns
    // ------------------------------------------------------------------------
    // B is 2^32 + 32,766 u below the saturated level, so once the level
    // saturates every frame waits 65,537 ns. Without saturation the wait
    // would be about 50 ms.
    begin
      longint ta, m;
      int held;
      ta = 64'hFFFF_FFFF;
      m  = 32767;
      shaper_setup(5, ta, 0, m);
      shaped[P10G][5] = 1;
      always_open[P10G][5] = 1;
      departs.delete();
      arrivals.delete();
      for (int n = 0; n < 24; n++) begin
        push_frame(P10G, 5, 1500);
        arrivals.push_back(mono_ext);
      end
      run_ns(24 * 1300 + 2 * 65537 + 5000);
      void'(lq_tb_log::check(
          departs.size() == 24,
          "shaper_saturate",
          $sformatf("%0d of 24 frames left", departs.size())
      ));
      held = shaper_model("shaper_saturate", ta, 0, m, 1524, 2000);
      void'(lq_tb_log::check(held == 2, "shaper_saturate", $sformatf("%0d frames held", held)));
      if (departs.size() == 24)
        void'(lq_tb_log::check(
            departs[23] - departs[22] >= 65537 && departs[23] - departs[22] <= 65537 + 85,
            "shaper_saturate",
            $sformatf("saturated wait %0d ns", departs[23] - departs[22])
        ));
      shaped[P10G][5] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Shaper: rates and burst written under traffic
    // ------------------------------------------------------------------------
    // The write lands between two departures. The due time already set
    // stands, and the next departure is charged with the new Ta and B.
    begin
      longint ta, tp, ta_new, m_new, change_at;
      int held;
      ta     = 20 * 65536;
      tp     = 65536;
      ta_new = 40 * 65536;
      m_new  = 300;
      shaper_setup(7, ta, tp, 100);
      shaped[P10G][7] = 1;
      always_open[P10G][7] = 1;
      departs.delete();
      arrivals.delete();
      for (int n = 0; n < 8; n++) begin
        push_frame(P10G, 7, 100);
        arrivals.push_back(mono_ext);
      end
      while (departs.size() < 3) @(posedge clk);
      run_ns(300);
      rb_access(1, P10G * 256 + 16 + 16 * 7 + 0, 32'(ta_new), data, err);
      rb_access(1, P10G * 256 + 16 + 16 * 7 + 8, 32'(m_new), data, err);
      change_at = mono_ext + 31;
      void'(lq_tb_log::check(
          departs.size() == 3, "shaper_write", "a departure came too close to the write"
      ));
      run_ns(40000);
      void'(lq_tb_log::check(
          departs.size() == 8,
          "shaper_write",
          $sformatf("%0d of 8 frames left", departs.size())
      ));
      held = shaper_model("shaper_write", ta, tp, 100, 124, 200, change_at, ta_new, tp, m_new);
      void'(lq_tb_log::check(held >= 5, "shaper_write", $sformatf("only %0d frames held", held)));
      shaped[P10G][7] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end

    // ------------------------------------------------------------------------
    // Shaper: enable cleared and set again with a due time pending
    // ------------------------------------------------------------------------
    // While disabled the class passes at once and its departures are not
    // recorded. Enabled again, its head waits for the kept due time.
    begin
      longint ta, tp, pending_due;
      int held;
      ta = 50 * 65536;
      tp = 2 * 65536;
      shaper_setup(6, ta, tp, 0);
      shaped[P10G][6] = 1;
      always_open[P10G][6] = 1;
      departs.delete();
      arrivals.delete();
      for (int n = 0; n < 2; n++) begin
        push_frame(P10G, 6, 100);
        arrivals.push_back(mono_ext);
      end
      while (departs.size() < 2) @(posedge clk);
      pending_due = departs[1] + 124 * 50;
      run_ns(500);
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      shaped[P10G][6] = 0;
      for (int n = 0; n < 3; n++) push_frame(P10G, 6, 100);
      run_ns(1500);
      void'(lq_tb_log::check(
          queue_q[P10G][6].size() == 0 && mono_ext < pending_due,
          "shaper_enable",
          "frames of a disabled class held back"
      ));
      shaped[P10G][6] = 1;
      rb_access(1, P10G * 256 + 0, 32'h40, data, err);
      for (int n = 0; n < 2; n++) begin
        push_frame(P10G, 6, 100);
        arrivals.push_back(mono_ext);
      end
      run_ns(16000);
      void'(lq_tb_log::check(
          departs.size() == 4,
          "shaper_enable",
          $sformatf("%0d of 4 recorded frames left", departs.size())
      ));
      held = shaper_model("shaper_enable", ta, tp, 0, 124, 200);
      void'(lq_tb_log::check(held == 3, "shaper_enable", $sformatf("%0d frames held", held)));
      shaped[P10G][6] = 0;
      rb_access(1, P10G * 256 + 0, 32'h0, data, err);
      clear_all();
    end
    run_ns(5000);

    // ------------------------------------------------------------------------
    // Heads still being written: a class 5 head whose frame is not yet
    // written far enough for its egress yields to class 0 frames that can
    // start, goes first once it is written, and goes alone when nothing else
    // is eligible. On a 1G port only the held numbers count, on a 10G port
    // only the open marks.
    // ------------------------------------------------------------------------
    for (int pi = 0; pi < 2; pi++) begin
      automatic int p = (pi == 0) ? P10G : P1G;
      automatic int pend_id;
      automatic int from;
      automatic int late;
      automatic int early;
      always_open[p][0] = 1;
      always_open[p][5] = 1;
      for (int n = 0; n < 40; n++) push_frame(p, 0, (p == P10G) ? 1000 : 200);
      push_frame(p, 5, 100);
      pend_id = queue_q[p][5][0].id;
      mark_pending(pend_id, p != P10G, p == P10G);
      sent.delete();
      run_ns((p == P10G) ? 4000 : 8000);
      early = sent.size();
      void'(lq_tb_log::check(
          early >= 2 && sent_index(pend_id) < 0,
          "written",
          $sformatf("port %0d: %0d class 0 frames sent, pending head %s", p, early,
                    (sent_index(pend_id) < 0) ? "waiting" : "sent")
      ));
      mark_clear();
      from = sent.size();
      run_ns((p == P10G) ? 4000 : 8000);
      // a class 0 frame may already be chosen when the mark clears
      late = sent_before(pend_id, from);
      void'(lq_tb_log::check(
          late >= 0 && late <= 1,
          "written",
          $sformatf("port %0d: written head after %0d more class 0 frames", p, late)
      ));
      clear_all();
      sent.delete();
      run_ns(3000);

      // the pending head alone is still chosen
      always_open[p][5] = 1;
      push_frame(p, 5, 100);
      pend_id = queue_q[p][5][0].id;
      mark_pending(pend_id, p != P10G, p == P10G);
      run_ns(3000);
      void'(lq_tb_log::check(sent_index(pend_id) >= 0, "written",
                             $sformatf("port %0d: pending head alone not sent", p)));
      mark_clear();
      clear_all();
      sent.delete();
      run_ns(3000);

      // the other set of marks does not hold the head back
      always_open[p][0] = 1;
      always_open[p][5] = 1;
      for (int n = 0; n < 10; n++) push_frame(p, 0, 200);
      push_frame(p, 5, 100);
      pend_id = queue_q[p][5][0].id;
      mark_pending(pend_id, p == P10G, p != P10G);
      run_ns(3000);
      early = sent_index(pend_id);
      void'(lq_tb_log::check(early >= 0 && early <= 1, "written",
                             $sformatf("port %0d: head held back by the other marks (index %0d)", p, early)));
      mark_clear();
      clear_all();
      sent.delete();
      run_ns(5000);
    end

    // ------------------------------------------------------------------------
    // Write wait: only a head that its write engine still marks may wait for
    // a chunk. Every frame here carries a receive stamp of just now.
    // ------------------------------------------------------------------------
    // Held exact fill, committed 3 us before its window (k = 0) or still
    // marked (k = 1): held and launched at the open
    for (int k = 0; k < 2; k++) begin
      for (int pi = 0; pi < 3; pi++) begin
        automatic int p = (pi == 0) ? P1G : (pi == 1) ? P10G : PH;
        automatic int elen = $urandom_range(400, 1500);
        run_ns(3000);
        sent.delete();
        t0  = now() + ((k == 0) ? 3000 : 1200);
        occ = occ_plan(p, elen);
        windows[p][7].push_back('{t0, t0 + occ});
        fresh_frames = 1;
        push_frame(p, 7, elen);
        fresh_frames = 0;
        id = queue_q[p][7][0].id;
        if (k == 1) mark_pending(id, p != P10G, p == P10G);
        run_ns(t0 - now() + occ + 500);
        mark_clear();
        if (lq_tb_log::check(sent_index(id) >= 0, "write wait",
                             $sformatf("port %0d %s frame filling its window (%0d ns) not sent", p,
                                       (k == 0) ? "committed" : "marked", occ)))
          void'(lq_tb_log::check(
              sent[sent_index(id)].hold && sent[sent_index(id)].start == t0, "write wait",
              $sformatf("port %0d %s frame: hold %0d, start %0d, open %0d", p,
                        (k == 0) ? "committed" : "marked", sent[sent_index(id)].hold,
                        sent[sent_index(id)].start, t0)));
        clear_all();
      end
    end

    // A window that opens 230 ns after the choice, later than the latest
    // presentation of a whole frame but not of one that port 9 is still
    // writing: the first is held and met, the second waits for the open
    rb_access(1, P10G * 256 + LQ_TSEL_LEAD, 230, data, err);
    ingress_port = P10G + 1;
    for (int k = 0; k < 2; k++) begin
      run_ns(3000);
      sent.delete();
      t0 = now() + 3000;
      windows[P10G][7].push_back('{t0, t0 + 20000});
      fresh_frames = 1;
      push_frame(P10G, 7, 1500);
      fresh_frames = 0;
      id = queue_q[P10G][7][0].id;
      if (k == 1) mark_pending(id, 0, 1, P10G + 1);
      run_ns(t0 - now() + 3000);
      mark_clear();
      if (lq_tb_log::check(sent_index(id) >= 0, "write wait",
                           $sformatf("%s frame for a near window not sent",
                                     (k == 0) ? "committed" : "marked"))) begin
        automatic wire_t w = sent[sent_index(id)];
        if (k == 0)
          void'(lq_tb_log::check(w.hold && w.start == t0, "write wait",
                                 $sformatf("committed frame: hold %0d, start %0d, open %0d",
                                           w.hold, w.start, t0)));
        else
          void'(lq_tb_log::check(!w.hold && w.start >= t0, "write wait",
                                 $sformatf("marked frame: hold %0d, start %0d, open %0d",
                                           w.hold, w.start, t0)));
      end
      clear_all();
    end
    rb_access(1, P10G * 256 + LQ_TSEL_LEAD, 2000, data, err);

    // Wire plan behind an unheld 1500-byte frame: a class 7 frame held for
    // a window that opens while the first is on the wire is planned from
    // its end, which carries the 270 ns write wait only while the first is
    // marked. The first frame's stamp comes 3 us late, after both choices.
    for (int k = 0; k < 2; k++) begin
      automatic longint late = (k == 1) ? 270 : 0;
      automatic longint gap;
      run_ns(3000);
      sent.delete();
      always_open[P10G][0] = 1;
      extra_delay[P10G] = 3000;
      fresh_frames = 1;
      push_frame(P10G, 0, 1500);
      fresh_frames = 0;
      if (k == 1) mark_pending(queue_q[P10G][0][0].id, 0, 1, P10G + 1);
      while (sent.size() == 0) @(posedge clk);
      extra_delay[P10G] = 0;
      always_open[P10G][0] = 0;
      t0 = now() + 600;
      windows[P10G][7].push_back('{t0, t0 + 20000});
      push_frame(P10G, 7, 100);
      run_ns(8000);
      mark_clear();
      if (lq_tb_log::check(sent.size() == 2, "write wait",
                           $sformatf("%0d of 2 frames sent behind an unheld frame", sent.size())))
      begin
        gap = sent[1].planned - sent[0].planned - occ_plan(P10G, 1500);
        void'(lq_tb_log::check(sent[1].hold && gap >= late - 3 && gap <= late + 3, "write wait",
                               $sformatf("%s first frame: second planned %0d ns after its end, hold %0d",
                                         (k == 0) ? "committed" : "marked", gap, sent[1].hold)));
      end
      clear_all();
    end
    ingress_port = 0;
    run_ns(3000);

    // Held frame behind a held frame: the class 7 window opens 16 ns after
    // the planned end of a class 0 frame that fills its own window, which
    // is more than the stamp's spread about the start. The first frame's
    // stamp is in before the second frame is queued, and the second must
    // still be planned at its open.
    sent.delete();
    t0 = now() + 1500;
    occ = occ_plan(P10G, 1333);
    windows[P10G][0].push_back('{t0, t0 + occ});
    windows[P10G][7].push_back('{t0 + occ + 16, t0 + occ + 2016});
    push_frame(P10G, 0, 1333);
    while (sent.size() == 0 || on_wire[P10G].size() != 0) @(posedge clk);
    run_ns(30);
    push_frame(P10G, 7, 89);
    run_ns(t0 + occ + 3000 - now());
    if (lq_tb_log::check(sent.size() == 2, "stamped plan",
                         $sformatf("%0d of 2 held frames sent", sent.size())))
      void'(lq_tb_log::check(sent[0].hold && sent[1].hold && sent[1].planned == t0 + occ + 16, "stamped plan",
                             $sformatf("second frame: hold %0d, start %0d planned, open %0d, stamp %0d ns after the first start",
                                       sent[1].hold, sent[1].planned, t0 + occ + 16, sent[0].stamp - sent[0].start)));
    clear_all();
    run_ns(3000);

    // Plan after a stamp at the longest delay: a class 7 window opens
    // exactly at the planned end of the stamped frame and its frame is
    // queued once that stamp is in. It must be held, planned at the open,
    // and find the wire free there. The stamped frame is held for a class 1
    // window that it fills (k = 0) or sent unheld right behind such a frame
    // (k = 1), on a wire 200 ppm long in the schedule count, the slowest
    // that the clock limits allow. The class 7 frame may start after the
    // real end only by the occupancy's margin over the wire, up to 3 ns per
    // frame.
    for (int pi = 0; pi < 2; pi++) begin
      for (int k = 0; k < 2; k++) begin
        automatic int p = (pi == 0) ? P1G : P10G;
        automatic int elen = $urandom_range(300, 1500);
        automatic int last_elen = elen;
        automatic longint open7;
        run_ns(3000);
        sent.delete();
        ppm[p] = 200;
        stamp_fixed[p] = (kind_of(p) == 0) ? 94 : 44;
        t0 = now() + 1500;
        occ = occ_plan(p, elen);
        windows[p][1].push_back('{t0, t0 + occ});
        push_frame(p, 1, elen);
        if (k == 1) begin
          while (sent.size() == 0) @(posedge clk);
          last_elen = $urandom_range(1000, 1500);
          always_open[p][0] = 1;
          push_frame(p, 0, last_elen);
        end
        while (sent.size() <= k || on_wire[p].size() != 0) @(posedge clk);
        always_open[p][0] = 0;
        run_ns(30);
        open7 = sent[k].planned + occ_plan(p, last_elen);
        windows[p][7].push_back('{open7, open7 + 2000});
        push_frame(p, 7, 100);
        run_ns(open7 + 3000 - now());
        if (lq_tb_log::check(sent.size() == k + 2, "stamp anchor",
                             $sformatf("port %0d %s: %0d of %0d frames sent", p,
                                       (k == 0) ? "held" : "unheld", sent.size(), k + 2))) begin
          automatic wire_t w = sent[k+1];
          void'(lq_tb_log::check(
              sent[k].hold == (k == 0) && w.hold && w.planned == open7 && w.start == w.planned &&
              w.start - sent[k].stop <= 3 * (k + 1), "stamp anchor",
              $sformatf("port %0d %s: class 7 hold %0d, planned %0d, started %0d, open %0d, real end %0d, stamp %0d ns after the start",
                        p, (k == 0) ? "held" : "unheld", w.hold, w.planned, w.start, open7, sent[k].stop,
                        sent[k].stamp - sent[k].start)));
        end
        stamp_fixed[p] = 0;
        ppm[p] = 0;
        clear_all();
      end
    end
    run_ns(3000);

    // ------------------------------------------------------------------------
    // Train on a drifting wire: a class 5 frame is held for its window's
    // open, and a back-to-back train of unheld class 5 frames follows it on
    // a wire 200 ppm longer (s = 0) or shorter (s = 1) than nominal in the
    // schedule count, the limits of a transmit clock and a core clock each
    // 100 ppm off. Stamps come at the real start plus any delay of the
    // launch-to-stamp range. The window is n occupancies at +100 ppm long,
    // so on the long wire the last frame would end after the close and must
    // be refused. A class 7 frame held for the window that opens at that
    // close must launch there. Every replay is checked as above.
    // ------------------------------------------------------------------------
    for (int pi = 0; pi < 2; pi++) begin
      for (int s = 0; s < 2; s++) begin
        automatic int p = (pi == 0) ? P1G : P10G;
        automatic int n = $urandom_range(8, 12);
        automatic int elen = $urandom_range(1446, 1518);
        automatic longint bytes = elen + ((p == P1G) ? 24 : 27);
        automatic longint close5;
        automatic int sent5 = 0;
        automatic int late5 = 0;
        automatic int held5 = 0;
        automatic int gaps5 = 0;
        run_ns(3000);
        sent.delete();
        ppm[p] = (s == 0) ? 200 : -200;
        replay_check[p] = 1;
        stamped[p].delete();
        replays = 0;
        // 524,341 and 52,435 / 65,536 ns per byte are 8 and 0.8 ns at +100 ppm
        occ = (bytes * ((p == P1G) ? 524341 : 52435) + 65535) / 65536;
        t0 = now() + 1500;
        close5 = t0 + n * occ;
        windows[p][5].push_back('{t0, close5});
        windows[p][7].push_back('{close5, close5 + 2000});
        push_frame(p, 5, elen);
        run_ns(t0 + 10 - now());
        for (int i = 1; i < n; i++) push_frame(p, 5, elen);
        push_frame(p, 7, 150);
        id = queue_q[p][7][0].id;
        run_ns(close5 + 3000 - now());
        foreach (sent[i]) begin
          if (sent[i].c != 5) continue;
          sent5++;
          held5 += sent[i].hold;
          if (i > 0 && sent[i].start_ps != sent[i-1].stop_ps) gaps5++;
          if (sent[i].stop_ps > close5 * 1000) late5++;
        end
        void'(lq_tb_log::check(
            late5 == 0 && sent5 >= n - 1 && (sent5 == n - 1 || p != P1G || s != 0), "drift",
            $sformatf("port %0d at %0d ppm: %0d of %0d frames of %0d bytes sent, %0d past the close",
                      p, ppm[p], sent5, n, elen, late5)));
        void'(lq_tb_log::check(
            held5 == 1 && sent.size() > 0 && sent[0].hold && gaps5 == 0, "drift",
            $sformatf("port %0d at %0d ppm: %0d class 5 frames held, %0d gaps in the train",
                      p, ppm[p], held5, gaps5)));
        if (lq_tb_log::check(sent_index(id) >= 0, "drift",
                             $sformatf("port %0d at %0d ppm: class 7 frame not sent", p, ppm[p]))) begin
          automatic wire_t w = sent[sent_index(id)];
          void'(lq_tb_log::check(
              w.hold && w.planned == close5 && w.start_ps == close5 * 1000, "drift",
              $sformatf("port %0d at %0d ppm: class 7 hold %0d, planned %0d, started %0d ps, open %0d",
                        p, ppm[p], w.hold, w.planned, w.start_ps, close5)));
        end
        void'(lq_tb_log::check(
            stamped[p].size() == 0 && replays == sent.size(), "drift",
            $sformatf("port %0d at %0d ppm: %0d replays for %0d frames, %0d stamps left",
                      p, ppm[p], replays, sent.size(), stamped[p].size())));
        $display("drift: port %0d at %0d ppm, %0d of %0d frames of %0d bytes sent, %0d replays",
                 p, ppm[p], sent5, n, elen, replays);
        replay_check[p] = 0;
        ppm[p] = 0;
        clear_all();
      end
    end
    run_ns(3000);

    lq_tb_log::finish();
  end

  initial begin
    #20ms;
    lq_tb_log::error("tb", "timeout");
    lq_tb_log::finish();
  end

  // A design that stops sending fails each later case only after its own
  // wait, so the run ends at the 25th error to stay short.
  always @(posedge clk) begin
    if (lq_tb_log::errors >= 25) lq_tb_log::finish();
  end

endmodule
