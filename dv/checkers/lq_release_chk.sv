// ============================================================================
// lq_release_chk.sv : dequeue lead and chunk release timing
// ============================================================================

// ============================================================================
// One Ethernet egress port
// ============================================================================
// Every copy is followed from its dequeue through the read engine and the
// egress contexts to its SFD at the pins. Copies pair with SFDs in order.
// A copy that egress discards never reaches the pins, and after a transmit
// reset or enable clear the port is not followed until egress and the pins
// have been idle together.
module lq_release_port_chk #(
    parameter bit FAST = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input logic        tx_clk,
    input logic        pin_en,
    input logic [63:0] pin_data,
    input logic [ 7:0] pin_ctrl,
    input logic        deq_valid,
    input logic        deq_ack,
    input logic        free_valid,
    input logic [31:0] lead,
    input logic        plan_lost,
    input logic        time_step,
    input logic        tx_up,
    input logic        rreq_fire,
    input logic [ 6:0] rreq_ccnt,
    input logic        head_take,
    input logic        head_valid,
    input logic        head_drop,
    input logic        next_valid,
    input logic        mac_take,
    input logic [ 8:0] out_index,
    input logic        read_release
);

  // ==========================================================================
  // Rules
  // ==========================================================================
  localparam real LEAD_LEAST_NS = FAST ? 75.0 : 100.0;
  localparam real LEAD_BASE_NS = FAST ? 600.0 : 2400.0;
  localparam real LEAD_EXTRA_NS = FAST ? 2200.0 : 17200.0;
  localparam int AHEAD_CHUNKS = FAST ? 9 : 8;
  localparam int BEHIND_CHUNKS = 1;
  localparam int QUIET_CYCLES = 400;

  localparam int SLOTS = 16;
  localparam int SFDS = 16;

  // ==========================================================================
  // SFD and bytes at the pins, transmit clock
  // ==========================================================================
  int       sfd_total;
  realtime  sfd_when    [SFDS];
  int       sfd_bytes   [SFDS];
  logic     pins_busy;
  int       pin_state;

  always @(posedge tx_clk) begin
    int lanes;
    int state;
    lanes = FAST ? 8 : 1;
    state = pin_state;
    for (int lane = 0; lane < lanes; lane++) begin
      logic [7:0] value;
      logic       control;
      value   = pin_data[lane*8+:8];
      control = FAST ? pin_ctrl[lane] : !pin_en;
      if (FAST && control && value == 8'hFB) begin
        state = 1;
      end else if (!FAST && !control && state == 0 && value == 8'h55) begin
        state = 1;
      end else if (state == 1 && !control && value == 8'hD5) begin
        sfd_when[sfd_total%SFDS]  = $realtime;
        sfd_bytes[sfd_total%SFDS] = 0;
        sfd_total                 = sfd_total + 1;
        state                     = 2;
      end else if (state == 2 && !control) begin
        sfd_bytes[(sfd_total-1)%SFDS] = sfd_bytes[(sfd_total-1)%SFDS] + 1;
      end else if (control || (state == 1 && value != 8'h55)) begin
        state = 0;
      end
    end
    pin_state = state;
    pins_busy = FAST ? (state != 0 || pin_ctrl != 8'hFF) : pin_en;
  end

  initial begin
    sfd_total = 0;
    pin_state = 0;
    pins_busy = 1'b0;
  end

  // ==========================================================================
  // Copies, core clock
  // ==========================================================================
  typedef enum int {
    QUEUED,
    IN_HEAD,
    IN_MAC,
    ON_WIRE,
    GONE
  } where_t;

  realtime slot_deq_when[SLOTS];
  longint  slot_lead    [SLOTS];
  logic    slot_paired  [SLOTS];
  int      slot_ccnt    [SLOTS];
  int      slot_read    [SLOTS];
  int      slot_sfd     [SLOTS];
  where_t  slot_where   [SLOTS];

  int      oldest;
  int      count;
  int      rreq_next;
  int      read_next;
  int      take_next;
  int      head_slot;
  int      pin_next;
  int      sfd_seen;

  logic    blind;
  int      quiet_run;
  logic    deq_pending;
  realtime deq_when;
  longint  lead_most;

  // results of this cycle, checked by the assertions below
  logic    lead_event;
  logic    lead_bounded;
  real     lead_ns;
  real     lead_limit_ns;
  logic    ahead_event;
  int      ahead_read;
  int      ahead_bytes;
  logic    behind_event;
  int      behind_read;
  int      behind_need;
  logic    pairing_ok;
  logic    order_ok;

  // measured extremes, printed at the end
  real     lead_least_seen = 1.0e12;
  real     lead_margin_seen = 1.0e12;
  int      ahead_most_seen = 0;
  int      behind_least_seen = 1000;
  int      leads_checked = 0;
  int      bounded_checked = 0;

  function automatic int slot_of(int index);
    return index % SLOTS;
  endfunction

  function automatic int bytes_of(int slot);
    if (slot_sfd[slot] < 0) return 0;
    return sfd_bytes[slot_sfd[slot]%SFDS];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest       <= 0;
      count        <= 0;
      rreq_next    <= 0;
      read_next    <= 0;
      take_next    <= 0;
      head_slot    <= -1;
      pin_next     <= 0;
      sfd_seen     <= sfd_total;
      blind        <= 1'b1;
      quiet_run    <= 0;
      deq_pending  <= 1'b0;
      lead_most    <= 0;
      lead_event   <= 1'b0;
      ahead_event  <= 1'b0;
      behind_event <= 1'b0;
      pairing_ok   <= 1'b1;
      order_ok     <= 1'b1;
    end else begin
      int     n_oldest;
      int     n_count;
      int     n_read;
      int     n_pin;
      int     n_sfd;
      int     n_head;
      logic   n_blind;
      int     n_quiet;
      int     slot;

      n_oldest = oldest;
      n_count  = count;
      n_read   = read_next;
      n_pin    = pin_next;
      n_sfd    = sfd_seen;
      n_head   = head_slot;
      n_blind  = blind;
      n_quiet  = quiet_run;

      lead_event   <= 1'b0;
      ahead_event  <= 1'b0;
      behind_event <= 1'b0;
      pairing_ok   <= 1'b1;
      order_ok     <= 1'b1;

      // A transmit reset or enable clear loses the pairing
      if (!tx_up) begin
        n_blind = 1'b1;
        n_quiet = 0;
      end else if (n_blind) begin
        if (!head_valid && !next_valid && !pins_busy) n_quiet = n_quiet + 1;
        else n_quiet = 0;
        if (n_quiet >= QUIET_CYCLES) n_blind = 1'b0;
      end

      // dequeue, answered one cycle after the request
      deq_pending <= deq_valid;
      if (deq_valid) deq_when <= $realtime;
      if (deq_pending && deq_ack) begin
        slot                = slot_of(n_oldest + n_count);
        slot_deq_when[slot] = deq_when;
        slot_lead[slot]     = (longint'(lead) > lead_most) ? longint'(lead) : lead_most;
        slot_paired[slot]   = !plan_lost && !n_blind;
        slot_ccnt[slot]     = -1;
        slot_read[slot]     = 0;
        slot_sfd[slot]      = -1;
        slot_where[slot]    = QUEUED;
        n_count             = n_count + 1;
        if (n_count > SLOTS) order_ok <= 1'b0;
        lead_most <= longint'(lead);
      end else if (longint'(lead) > lead_most) begin
        lead_most <= longint'(lead);
      end

      // a time step or a lost wire plan ends the most-lead rule of waiting copies
      if (time_step || !tx_up) begin
        for (int k = 0; k < n_count; k++) begin
          if (slot_sfd[slot_of(n_oldest+k)] < 0) slot_paired[slot_of(n_oldest+k)] = 1'b0;
        end
      end

      // read request, in dequeue order
      if (rreq_fire) begin
        if (rreq_next >= n_oldest + n_count) order_ok <= 1'b0;
        else slot_ccnt[slot_of(rreq_next)] = int'(rreq_ccnt);
        rreq_next <= rreq_next + 1;
      end

      // chunk release by the read engine
      if (read_release) begin
        slot = slot_of(n_read);
        if (n_read >= n_oldest + n_count || slot_ccnt[slot] <= 0) begin
          order_ok <= 1'b0;
        end else begin
          slot_read[slot] = slot_read[slot] + 1;
          if (slot_where[slot] != GONE) begin
            ahead_event <= 1'b1;
            ahead_read  <= slot_read[slot];
            ahead_bytes <= bytes_of(slot);
          end
          if (slot_read[slot] == slot_ccnt[slot]) n_read = n_read + 1;
        end
      end

      // egress contexts: the head's flags belong to it from the cycle after it is taken
      if (n_head >= 0 && !head_take && slot_where[n_head] == IN_HEAD) begin
        if (head_drop) slot_where[n_head] = GONE;
        else if (mac_take && out_index == 9'd0) slot_where[n_head] = n_blind ? GONE : IN_MAC;
      end
      if (head_take) begin
        if (take_next >= n_oldest + n_count) begin
          order_ok <= 1'b0;
        end else begin
          n_head             = slot_of(take_next);
          slot_where[n_head] = n_blind ? GONE : IN_HEAD;
        end
        take_next <= take_next + 1;
      end
      // a copy cut off at transmit is released without being sent
      if (n_blind) begin
        for (int k = 0; k < n_count; k++) begin
          slot = slot_of(n_oldest + k);
          if (slot_where[slot] == IN_MAC || (!tx_up && slot_where[slot] == ON_WIRE)) slot_where[slot] = GONE;
        end
      end

      // SFDs at the pins pair with copies in the MAC, in order
      while (n_sfd < sfd_total) begin
        if (!n_blind) begin
          while (n_pin < n_oldest + n_count && slot_where[slot_of(n_pin)] == GONE) n_pin++;
          if (n_pin >= n_oldest + n_count || slot_where[slot_of(n_pin)] != IN_MAC) begin
            pairing_ok <= 1'b0;
          end else begin
            real limit;
            slot                 = slot_of(n_pin);
            slot_where[slot]     = ON_WIRE;
            slot_sfd[slot]       = n_sfd;
            limit                = (real'(slot_lead[slot]) > LEAD_BASE_NS) ? real'(slot_lead[slot]) :
                LEAD_BASE_NS;
            lead_event    <= 1'b1;
            lead_bounded  <= slot_paired[slot];
            lead_ns       <= (sfd_when[n_sfd%SFDS] - slot_deq_when[slot]) / 1ns;
            lead_limit_ns <= limit + LEAD_EXTRA_NS;
            n_pin++;
          end
        end
        n_sfd++;
      end

      // least release of the copy on the wire
      for (int k = 0; k < n_count; k++) begin
        slot = slot_of(n_oldest + k);
        if (slot_where[slot] == ON_WIRE) begin
          int need;
          need = 1 + bytes_of(slot) / 32;
          if (need > slot_ccnt[slot]) need = slot_ccnt[slot];
          behind_event <= 1'b1;
          behind_read  <= slot_read[slot];
          behind_need  <= need;
        end
      end

      // retire copies that are read and off the wire or discarded
      while (n_count > 0) begin
        slot = slot_of(n_oldest);
        if (!(slot_ccnt[slot] > 0 && slot_read[slot] == slot_ccnt[slot])) break;
        if (slot_where[slot] == ON_WIRE && slot_sfd[slot] == sfd_total - 1 && pins_busy) break;
        if (slot_where[slot] != ON_WIRE && slot_where[slot] != GONE) break;
        if (n_head == slot) n_head = -1;
        n_oldest++;
        n_count--;
      end
      if (n_pin < n_oldest) n_pin = n_oldest;

      oldest    <= n_oldest;
      count     <= n_count;
      read_next <= n_read;
      pin_next  <= n_pin;
      sfd_seen  <= n_sfd;
      head_slot <= n_head;
      blind     <= n_blind;
      quiet_run <= n_quiet;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_order :
  assert property (order_ok)
  else $error("release: assertion a_order failed, a read or hand-off with no dequeued copy");

  a_pairing :
  assert property (pairing_ok)
  else $error("release: assertion a_pairing failed, an SFD at the pins with no copy in the MAC");

  a_lead_least :
  assert property (lead_event |-> lead_ns >= LEAD_LEAST_NS)
  else $error("release: assertion a_lead_least failed, dequeue %0.1f ns before its SFD", lead_ns);

  a_lead_most :
  assert property (lead_event && lead_bounded |-> lead_ns <= lead_limit_ns)
  else
    $error(
        "release: assertion a_lead_most failed, dequeue %0.1f ns before its SFD, bound %0.1f ns",
        lead_ns,
        lead_limit_ns
    );

  a_release_ahead :
  assert property (ahead_event |-> ahead_read <= AHEAD_CHUNKS + ahead_bytes / 32)
  else
    $error(
        "release: assertion a_release_ahead failed, %0d chunks released at %0d bytes past the SFD",
        ahead_read,
        ahead_bytes
    );

  a_release_behind :
  assert property (behind_event |-> behind_read >= behind_need)
  else
    $error(
        "release: assertion a_release_behind failed, %0d chunks released where %0d have left",
        behind_read,
        behind_need
    );

  // the descriptor answer and the free are both registered from the hit
  a_desc_free :
  assert property (deq_valid ##1 deq_ack |-> ##[0:1] free_valid)
  else $error("release: assertion a_desc_free failed, descriptor not free by dequeue + 2");

  // ==========================================================================
  // Coverage of the rules
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (rst_n && lead_event) begin
      leads_checked <= leads_checked + 1;
      if (lead_ns < lead_least_seen) lead_least_seen <= lead_ns;
      if (lead_bounded) begin
        bounded_checked <= bounded_checked + 1;
        if (lead_limit_ns - lead_ns < lead_margin_seen) lead_margin_seen <= lead_limit_ns - lead_ns;
      end
    end
    if (rst_n && ahead_event && ahead_read - ahead_bytes / 32 > ahead_most_seen)
      ahead_most_seen <= ahead_read - ahead_bytes / 32;
    if (rst_n && behind_event && behind_read - behind_need < behind_least_seen)
      behind_least_seen <= behind_read - behind_need;
  end

  final
    if (leads_checked != 0)
      $display(
          "release: %m %0d SFDs paired, least lead %0.1f ns, %0d bounded with least margin %0.1f ns, at most %0d chunks ahead, least spare %0d",
          leads_checked,
          lead_least_seen,
          bounded_checked,
          lead_margin_seen,
          ahead_most_seen,
          behind_least_seen
      );

endmodule

// ============================================================================
// Commit drops and the whole switch
// ============================================================================
// A frame dropped at commit, or a copy refused for its queue maximum SDU,
// has its chunks walked and freed within DROP_BOUND cycles of the commit,
// unless a time step or the fall of a 1G port's transmit enable (a reset or
// a clear) came in the STORM_CYCLES before it.
module lq_release_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [  7:0] gmii_tx_clk,
    input logic [ 63:0] gmii_txd,
    input logic [  7:0] gmii_tx_en,
    input logic [  1:0] xgmii_tx_clk,
    input logic [127:0] xgmii_txd,
    input logic [ 15:0] xgmii_txc,
    input logic [ 10:0] deq_valid,
    input logic [ 10:0] deq_ack,
    input logic [ 10:0] free_valid,
    input logic [319:0] lead,
    input logic [  9:0] plan_lost,
    input logic         time_step,
    input logic [  9:0] tx_up,
    input logic [ 10:0] rreq_valid,
    input logic [ 10:0] rreq_ready,
    input logic [428:0] rreq_rec,
    input logic [  9:0] head_take,
    input logic [  9:0] head_valid,
    input logic [  9:0] head_drop,
    input logic [  9:0] next_valid,
    input logic [  9:0] mac_take,
    input logic [ 89:0] out_index,
    input logic         c_read,
    input logic [  3:0] c_port,
    input logic         cd_valid,
    input logic         take_cd,
    input logic         walk_grant,
    input logic         walk_last,
    input logic         walk_removed,
    input logic         walk_active
);

  localparam int DROP_BOUND = 30000;
  localparam int STORM_CYCLES = 6000;
  localparam int JOBS = 32;

  logic [639:0] pin_data;
  logic [ 79:0] pin_ctrl;
  logic [  9:0] pin_en;
  logic [  9:0] tx_clk;

  assign pin_data = {xgmii_txd, 56'd0, gmii_txd[63:56], 56'd0, gmii_txd[55:48], 56'd0,
                     gmii_txd[47:40], 56'd0, gmii_txd[39:32], 56'd0, gmii_txd[31:24], 56'd0,
                     gmii_txd[23:16], 56'd0, gmii_txd[15:8], 56'd0, gmii_txd[7:0]};
  assign pin_ctrl = {xgmii_txc, 64'd0};
  assign pin_en   = {2'b11, gmii_tx_en};
  assign tx_clk   = {xgmii_tx_clk, gmii_tx_clk};

  genvar gp;
  generate
    for (gp = 0; gp < 10; gp++) begin : g_port
      lq_release_port_chk #(
          .FAST(gp >= 8)
      ) u_port_chk (
          .clk         (clk),
          .rst_n       (rst_n),
          .tx_clk      (tx_clk[gp]),
          .pin_en      (pin_en[gp]),
          .pin_data    (pin_data[gp*64+:64]),
          .pin_ctrl    (pin_ctrl[gp*8+:8]),
          .deq_valid   (deq_valid[gp]),
          .deq_ack     (deq_ack[gp]),
          .free_valid  (free_valid[gp]),
          .lead        (lead[gp*32+:32]),
          .plan_lost   (plan_lost[gp]),
          .time_step   (time_step),
          .tx_up       (tx_up[gp]),
          .rreq_fire   (rreq_valid[gp] && rreq_ready[gp]),
          .rreq_ccnt   (rreq_rec[gp*39+14+:7]),
          .head_take   (head_take[gp]),
          .head_valid  (head_valid[gp]),
          .head_drop   (head_drop[gp]),
          .next_valid  (next_valid[gp]),
          .mac_take    (mac_take[gp]),
          .out_index   (out_index[gp*9+:9]),
          .read_release(c_read && c_port == gp)
      );
    end
  endgenerate

  // ==========================================================================
  // Commit-drop release bound
  // ==========================================================================
  longint cycle;
  longint storm_last;
  logic [7:0] slow_up_q;
  longint job_when    [JOBS];
  logic   job_excused [JOBS];
  int     job_head;
  int     job_count;
  logic   job_walking;
  longint job_wait;
  logic   job_late;
  longint wait_most = 0;
  longint wait_most_excused = 0;
  int     jobs_done = 0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle       <= 0;
      slow_up_q   <= 8'd0;
      storm_last  <= -longint'(STORM_CYCLES) - 1;
      job_head    <= 0;
      job_count   <= 0;
      job_walking <= 1'b0;
      job_late    <= 1'b0;
    end else begin
      int n_head;
      int n_count;
      n_head  = job_head;
      n_count = job_count;
      cycle <= cycle + 1;
      slow_up_q <= tx_up[7:0];
      if (time_step || (slow_up_q & ~tx_up[7:0]) != 8'd0) storm_last <= cycle;

      if (cd_valid) begin
        job_when[(n_head+n_count)%JOBS]    = cycle;
        job_excused[(n_head+n_count)%JOBS] = (cycle - storm_last) <= STORM_CYCLES;
        n_count                            = n_count + 1;
      end
      if (take_cd) job_walking <= 1'b1;

      // the last chunk's grant reaches the free list three cycles later
      if (walk_grant && walk_last && !walk_removed && job_walking) begin
        longint waited;
        waited = cycle + 3 - job_when[n_head];
        if (job_excused[n_head]) begin
          if (waited > wait_most_excused) wait_most_excused <= waited;
        end else if (waited > wait_most) begin
          wait_most <= waited;
        end
        jobs_done <= jobs_done + 1;
        job_walking <= take_cd;
        n_head  = (n_head + 1) % JOBS;
        n_count = n_count - 1;
      end

      job_wait <= (n_count > 0) ? cycle + 1 - job_when[n_head] : 0;
      job_late <= n_count > 0 && !job_excused[n_head] && cycle + 1 - job_when[n_head] > DROP_BOUND;
      job_head  <= n_head;
      job_count <= n_count;
    end
  end

  a_drop_freed :
  assert property (@(posedge clk) disable iff (!rst_n) !job_late)
  else $error("release: assertion a_drop_freed failed, commit drop not free after %0d cycles", job_wait);

  a_drop_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) job_count >= 0 && job_count <= 16)
  else $error("release: assertion a_drop_jobs failed, %0d commit drops tracked", job_count);

  final
    $display(
        "release: %0d commit drops freed, longest %0d cycles, longest after a step or 1G transmit stop %0d",
        jobs_done,
        wait_most,
        wait_most_excused
    );

endmodule

bind lq_top lq_release_chk u_release_chk (
    .clk         (clk),
    .rst_n       (core_rst_n),
    .gmii_tx_clk (gmii_tx_clk),
    .gmii_txd    (gmii_txd),
    .gmii_tx_en  (gmii_tx_en),
    .xgmii_tx_clk(xgmii_tx_clk),
    .xgmii_txd   (xgmii_txd),
    .xgmii_txc   (xgmii_txc),
    .deq_valid   (tsel_deq_valid),
    .deq_ack     (oq_deq_ack),
    .free_valid  (oq_free_valid),
    .lead        (u_tsel.lead[10*32-1:0]),
    .plan_lost   ({u_tsel.g_port[9].u_port.resync_q,
                   u_tsel.g_port[8].u_port.resync_q,
                   u_tsel.g_port[7].u_port.resync_q,
                   u_tsel.g_port[6].u_port.resync_q,
                   u_tsel.g_port[5].u_port.resync_q,
                   u_tsel.g_port[4].u_port.resync_q,
                   u_tsel.g_port[3].u_port.resync_q,
                   u_tsel.g_port[2].u_port.resync_q,
                   u_tsel.g_port[1].u_port.resync_q,
                   u_tsel.g_port[0].u_port.resync_q}),
    .time_step   (time_step),
    .tx_up       (mac_tx_up),
    .rreq_valid  (egr_rreq_valid),
    .rreq_ready  (buf_rreq_ready),
    .rreq_rec    (egr_rreq_rec),
    .head_take   ({u_egr.g_port[9].u_port.head_take_s0,
                   u_egr.g_port[8].u_port.head_take_s0,
                   u_egr.g_port[7].u_port.head_take_s0,
                   u_egr.g_port[6].u_port.head_take_s0,
                   u_egr.g_port[5].u_port.head_take_s0,
                   u_egr.g_port[4].u_port.head_take_s0,
                   u_egr.g_port[3].u_port.head_take_s0,
                   u_egr.g_port[2].u_port.head_take_s0,
                   u_egr.g_port[1].u_port.head_take_s0,
                   u_egr.g_port[0].u_port.head_take_s0}),
    .head_valid  ({u_egr.g_port[9].u_port.head_valid_q,
                   u_egr.g_port[8].u_port.head_valid_q,
                   u_egr.g_port[7].u_port.head_valid_q,
                   u_egr.g_port[6].u_port.head_valid_q,
                   u_egr.g_port[5].u_port.head_valid_q,
                   u_egr.g_port[4].u_port.head_valid_q,
                   u_egr.g_port[3].u_port.head_valid_q,
                   u_egr.g_port[2].u_port.head_valid_q,
                   u_egr.g_port[1].u_port.head_valid_q,
                   u_egr.g_port[0].u_port.head_valid_q}),
    .head_drop   ({u_egr.g_port[9].u_port.head_drop_q,
                   u_egr.g_port[8].u_port.head_drop_q,
                   u_egr.g_port[7].u_port.head_drop_q,
                   u_egr.g_port[6].u_port.head_drop_q,
                   u_egr.g_port[5].u_port.head_drop_q,
                   u_egr.g_port[4].u_port.head_drop_q,
                   u_egr.g_port[3].u_port.head_drop_q,
                   u_egr.g_port[2].u_port.head_drop_q,
                   u_egr.g_port[1].u_port.head_drop_q,
                   u_egr.g_port[0].u_port.head_drop_q}),
    .next_valid  ({u_egr.g_port[9].u_port.next_valid_q,
                   u_egr.g_port[8].u_port.next_valid_q,
                   u_egr.g_port[7].u_port.next_valid_q,
                   u_egr.g_port[6].u_port.next_valid_q,
                   u_egr.g_port[5].u_port.next_valid_q,
                   u_egr.g_port[4].u_port.next_valid_q,
                   u_egr.g_port[3].u_port.next_valid_q,
                   u_egr.g_port[2].u_port.next_valid_q,
                   u_egr.g_port[1].u_port.next_valid_q,
                   u_egr.g_port[0].u_port.next_valid_q}),
    .mac_take    ({u_egr.g_port[9].u_port.mac_take_s0,
                   u_egr.g_port[8].u_port.mac_take_s0,
                   u_egr.g_port[7].u_port.mac_take_s0,
                   u_egr.g_port[6].u_port.mac_take_s0,
                   u_egr.g_port[5].u_port.mac_take_s0,
                   u_egr.g_port[4].u_port.mac_take_s0,
                   u_egr.g_port[3].u_port.mac_take_s0,
                   u_egr.g_port[2].u_port.mac_take_s0,
                   u_egr.g_port[1].u_port.mac_take_s0,
                   u_egr.g_port[0].u_port.mac_take_s0}),
    .out_index   ({u_egr.g_port[9].u_port.out_index_q,
                   u_egr.g_port[8].u_port.out_index_q,
                   u_egr.g_port[7].u_port.out_index_q,
                   u_egr.g_port[6].u_port.out_index_q,
                   u_egr.g_port[5].u_port.out_index_q,
                   u_egr.g_port[4].u_port.out_index_q,
                   u_egr.g_port[3].u_port.out_index_q,
                   u_egr.g_port[2].u_port.out_index_q,
                   u_egr.g_port[1].u_port.out_index_q,
                   u_egr.g_port[0].u_port.out_index_q}),
    .c_read      (u_buf.u_slot.c_read_q),
    .c_port      (u_buf.u_slot.c_port_q),
    .cd_valid    (u_buf.cd_valid),
    .take_cd     (u_buf.u_walker.take_cd),
    .walk_grant  (u_buf.wk_grant),
    .walk_last   (u_buf.wk_cand_last),
    .walk_removed(u_buf.u_walker.removed_q),
    .walk_active (u_buf.u_walker.active_q)
);
