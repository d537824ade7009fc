// ============================================================================
// tb_lq_oq.sv : output queue unit test against a queue model
// ============================================================================

module tb_lq_oq;

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam int NP = 11;
  localparam int NQ = 88;
  localparam int PERIOD_PS = 3000;
  localparam int NS_PER_CYCLE = 3;
  localparam int HIDDEN_LIMIT = 24;
  localparam int EXPIRY_LIMIT = 666;  // 2 us of core cycles

  // ==========================================================================
  // Device
  // ==========================================================================
  logic              clk = 1'b0;
  logic              rst_n = 1'b0;
  logic [      31:0] time_mono;
  logic              enq_valid;
  logic [      10:0] enq_mask;
  logic [     129:0] enq_rec;
  logic [      87:0] head_valid;
  logic [88*143-1:0] head_rec;
  logic [      87:0] lock;
  logic [      10:0] deq_valid;
  logic [  11*3-1:0] deq_class;
  logic [ 11*11-1:0] deq_desc;
  logic [      10:0] deq_ack;
  logic [      10:0] deq_nak;
  logic [      10:0] free_valid;
  logic [  11*3-1:0] free_class;
  logic [      10:0] disc_valid;
  logic [      10:0] disc_ready;
  logic [ 11*28-1:0] disc_rec;
  logic              rb_req;
  logic              rb_wr;
  logic [      11:0] rb_addr;
  logic [      31:0] rb_wdata;
  logic              rb_ack;
  logic              rb_err;
  logic [      31:0] rb_rdata;
  logic [      15:0] irq_evt;
  logic              init_done;

  always #(PERIOD_PS / 2) clk = ~clk;

  lq_oq dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .time_mono (time_mono),
      .enq_valid (enq_valid),
      .enq_mask  (enq_mask),
      .enq_rec   (enq_rec),
      .head_valid(head_valid),
      .head_rec  (head_rec),
      .lock      (lock),
      .deq_valid (deq_valid),
      .deq_class (deq_class),
      .deq_desc  (deq_desc),
      .deq_ack   (deq_ack),
      .deq_nak   (deq_nak),
      .free_valid(free_valid),
      .free_class(free_class),
      .disc_valid(disc_valid),
      .disc_ready(disc_ready),
      .disc_rec  (disc_rec),
      .rb_req    (rb_req),
      .rb_wr     (rb_wr),
      .rb_addr   (rb_addr),
      .rb_wdata  (rb_wdata),
      .rb_ack    (rb_ack),
      .rb_err    (rb_err),
      .rb_rdata  (rb_rdata),
      .irq_evt   (irq_evt),
      .init_done (init_done)
  );

  // Observation points: removal pulses, free counts and the registered
  // residence comparison of the queues that the directed cases use
  wire [87:0] res_drop;
  logic [11:0] free_count[NP];
  for (genvar p = 0; p < NP; p++) begin : g_obs
    assign res_drop[p*8+:8] = dut.g_port[p].u_port.res_take;
    assign free_count[p] = dut.g_port[p].u_port.free_count;
  end
  wire [23:0] dt8_age = dut.g_port[1].u_port.age_q[3*24+:24];
  wire        dt8_age_valid = dut.g_port[1].u_port.age_valid_q[3];
  wire        dt8_exp = dut.g_port[1].u_port.expired_q[3];
  wire [23:0] dt7_age = dut.g_port[3].u_port.age_q[0*24+:24];
  wire        dt7_age_valid = dut.g_port[3].u_port.age_valid_q[0];
  wire        dt7_exp = dut.g_port[3].u_port.expired_q[0];

  // ==========================================================================
  // Model
  // ==========================================================================
  typedef struct {
    logic [13:0] first;
    logic [6:0]  ccnt;
    logic [10:0] len;
    logic [3:0]  copies;
    logic [2:0]  cls;
    logic [3:0]  inport;
    logic [23:0] arrival;
    logic [1:0]  ntags;
    logic [11:0] vid;
    logic [2:0]  pcp;
    logic        dei;
    logic        ptp;
    logic [31:0] itime;
    logic [10:0] untag;
    int          desc;
  } entry_t;

  entry_t        mq           [NQ] [$];
  entry_t        mdisc        [NP] [$];
  int            released     [NP] [8];
  int            outstanding  [NP];
  int            res_count    [NQ];
  int            bound        [NQ];
  int            hidden       [NQ];
  int            expired_for  [NQ];
  int            res_cycle    [NQ];
  logic   [10:0] exp_answer_v;
  logic   [10:0] exp_answer;
  int            errors = 0;
  int            cyc = 0;
  int n_enq = 0, n_ack = 0, n_nak = 0, n_res = 0, n_disc = 0;
  logic [13:0] next_first = 14'd1;

  function automatic int port_depth(int p);
    return (p == 8 || p == 9) ? LQ_DESC_10G : LQ_DESC_1G;
  endfunction

  function automatic logic [23:0] now_units();
    return time_mono[29:6];
  endfunction

  function automatic int age_of(entry_t e);
    return int'(24'(now_units() - e.arrival));
  endfunction

  // Expected descriptor record from the tag rules of the unit interface
  function automatic logic [142:0] expected_rec(entry_t e, int p, logic [10:0] desc);
    logic [142:0] r = '0;
    logic is_tagged = (e.ntags != 2'd0);
    logic untag = e.untag[p];
    logic [1:0] edit = (untag && is_tagged) ? LQ_EDIT_REMOVE : (!untag && !is_tagged) ? LQ_EDIT_INSERT : LQ_EDIT_KEEP;
    logic [10:0] elen = (edit == LQ_EDIT_REMOVE) ? e.len - 11'd4 : (edit == LQ_EDIT_INSERT) ? e.len + 11'd4 : e.len;
    r[LQ_DREC_FIRST_LSB+:14] = e.first;
    r[LQ_DREC_CCNT_LSB+:7] = e.ccnt;
    r[LQ_DREC_LEN_LSB+:11] = e.len;
    r[LQ_DREC_ELEN_LSB+:11] = elen;
    r[LQ_DREC_COPIES_LSB+:4] = e.copies;
    r[LQ_DREC_CLASS_LSB+:3] = e.cls;
    r[LQ_DREC_INPORT_LSB+:4] = e.inport;
    r[LQ_DREC_ARRIVAL_LSB+:24] = e.arrival;
    r[LQ_DREC_EDIT_LSB+:2] = edit;
    r[LQ_DREC_VID_LSB+:12] = e.vid;
    r[LQ_DREC_PCP_LSB+:3] = e.pcp;
    r[LQ_DREC_DEI_BIT] = e.dei;
    r[LQ_DREC_PTP_BIT] = e.ptp;
    r[LQ_DREC_ITIME_LSB+:32] = (p == LQ_PORT_HOST) ? e.itime : 32'd0;
    r[LQ_DREC_DESC_LSB+:11] = desc;
    r[LQ_DREC_NTAGS_LSB+:2] = e.ntags;
    return r;
  endfunction

  function automatic logic [129:0] erec_of(entry_t e);
    logic [129:0] r = '0;
    r[LQ_EREC_FIRST_LSB+:14] = e.first;
    r[LQ_EREC_CCNT_LSB+:7] = e.ccnt;
    r[LQ_EREC_LEN_LSB+:11] = e.len;
    r[LQ_EREC_COPIES_LSB+:4] = e.copies;
    r[LQ_EREC_CLASS_LSB+:3] = e.cls;
    r[LQ_EREC_INPORT_LSB+:4] = e.inport;
    r[LQ_EREC_ARRIVAL_LSB+:24] = e.arrival;
    r[LQ_EREC_NTAGS_LSB+:2] = e.ntags;
    r[LQ_EREC_VID_LSB+:12] = e.vid;
    r[LQ_EREC_PCP_LSB+:3] = e.pcp;
    r[LQ_EREC_DEI_BIT] = e.dei;
    r[LQ_EREC_PTP_BIT] = e.ptp;
    r[LQ_EREC_ITIME_LSB+:32] = e.itime;
    r[LQ_EREC_UNTAG_LSB+:11] = e.untag;
    return r;
  endfunction

  function automatic entry_t random_entry(logic [2:0] cls, int old_units);
    entry_t e;
    e.first    = next_first;
    next_first = next_first + 14'd1;
    e.ccnt     = 7'($urandom_range(1, 48));
    e.len      = 11'($urandom_range(60, 1522));
    e.copies   = 4'($urandom_range(1, 11));
    e.cls      = cls;
    e.inport   = 4'($urandom_range(0, 10));
    e.arrival  = now_units() - 24'(old_units);
    e.ntags    = 2'($urandom_range(0, 2));
    e.vid      = 12'($urandom);
    e.pcp      = 3'($urandom);
    e.dei      = 1'($urandom);
    e.ptp      = 1'($urandom);
    e.itime    = $urandom;
    e.untag    = 11'($urandom);
    e.desc     = -1;
    return e;
  endfunction

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // ==========================================================================
  // Model checks, one pass per cycle on the values of that cycle
  // ==========================================================================
  logic [10:0] enq_ports;

  always @(posedge clk) begin
    if (rst_n) begin
      // answers to last cycle's dequeues
      for (int p = 0; p < NP; p++) begin
        if (deq_ack[p] || deq_nak[p]) begin
          if (!exp_answer_v[p]) fail($sformatf("port %0d answer without request", p));
          else if (deq_ack[p] != exp_answer[p])
            fail($sformatf(
                 "port %0d answered %s, model says %s",
                 p,
                 deq_ack[p] ? "ack" : "nak",
                 exp_answer[p] ? "ack" : "nak"
                 ));
          if (deq_ack[p]) n_ack++;
          else n_nak++;
        end else if (exp_answer_v[p]) begin
          fail($sformatf("port %0d dequeue not answered", p));
        end
      end

      // heads against the model
      enq_ports = enq_valid ? enq_mask : 11'd0;
      for (int q = 0; q < NQ; q++) begin
        automatic int p = q / 8;
        if (head_valid[q]) begin
          automatic logic [142:0] got = head_rec[q*143+:143];
          automatic logic [ 10:0] desc = got[LQ_DREC_DESC_LSB+:11];
          hidden[q] = 0;
          if (mq[q].size() == 0) begin
            fail($sformatf("queue %0d shows a head while empty", q));
          end else begin
            if (mq[q][0].desc < 0) mq[q][0].desc = int'(desc);
            if (got != expected_rec(mq[q][0], p, 11'(mq[q][0].desc)))
              fail($sformatf(
                   "queue %0d head %h, model %h",
                   q,
                   got,
                   expected_rec(
                       mq[q][0], p, 11'(mq[q][0].desc)
                   )
                   ));
          end
        end else if (mq[q].size() != 0 && !enq_ports[p]) begin
          hidden[q]++;
          if (hidden[q] == HIDDEN_LIMIT) fail($sformatf("queue %0d head hidden too long", q));
        end
      end

      // dequeues of this cycle
      exp_answer_v = deq_valid;
      for (int p = 0; p < NP; p++) begin
        if (deq_valid[p]) begin
          automatic int q = p * 8 + int'(deq_class[p*3+:3]);
          automatic
          logic
          hit = (mq[q].size() != 0) && head_valid[q] && (mq[q][0].desc == int'(deq_desc[p*11+:11]));
          exp_answer[p] = hit;
          if (hit) begin
            void'(mq[q].pop_front());
            released[p][q%8]++;
          end
        end
      end

      // residence removals of this cycle
      for (int q = 0; q < NQ; q++) begin
        automatic int p = q / 8;
        if (res_drop[q]) begin
          n_res++;
          res_cycle[q] = cyc;
          if (mq[q].size() == 0 || !head_valid[q]) begin
            fail($sformatf("queue %0d residence removal without a head", q));
          end else begin
            if (lock[q]) fail($sformatf("queue %0d locked head removed", q));
            if (bound[q] == 0 || age_of(mq[q][0]) <= bound[q])
              fail($sformatf(
                   "queue %0d head removed at age %0d, bound %0d", q, age_of(mq[q][0]), bound[q]));
            mdisc[p].push_back(mq[q].pop_front());
            res_count[q]++;
          end
        end
        // an expired, visible, unlocked head must go within 2 us
        if (mq[q].size() != 0 && head_valid[q] && !lock[q] && bound[q] != 0 && age_of(
                mq[q][0]
            ) > bound[q] + 1) begin
          expired_for[q]++;
          if (expired_for[q] == EXPIRY_LIMIT) fail($sformatf("queue %0d expired head kept", q));
        end else begin
          expired_for[q] = 0;
        end
      end

      // discard hand-off and frees
      for (int p = 0; p < NP; p++) begin
        if (disc_valid[p] && disc_ready[p]) begin
          automatic logic [27:0] d = disc_rec[p*28+:28];
          automatic int found = -1;
          n_disc++;
          foreach (mdisc[p][i]) begin
            if (found < 0 && mdisc[p][i].first == d[LQ_DISC_FIRST_LSB+:14] &&
                mdisc[p][i].ccnt == d[LQ_DISC_CCNT_LSB+:7] &&
                mdisc[p][i].copies == d[LQ_DISC_COPIES_LSB+:4] &&
                mdisc[p][i].cls == d[LQ_DISC_CLASS_LSB+:3])
              found = i;
          end
          if (found < 0) begin
            fail($sformatf("port %0d discard %h not removed by residence", p, d));
          end else begin
            released[p][mdisc[p][found].cls]++;
            mdisc[p].delete(found);
          end
        end
        if (free_valid[p]) begin
          automatic int c = int'(free_class[p*3+:3]);
          if (released[p][c] == 0) fail($sformatf("port %0d free of class %0d not released", p, c));
          else released[p][c]--;
          outstanding[p]--;
        end
      end
      cyc++;
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int   enq_rate = 0;  // percent per cycle
  int   deq_rate = 0;  // percent per cycle and port
  int   burst_port = -1;
  int   hold_port = -1;  // dequeues off on this port
  logic rnd_on = 1'b0;
  logic disc_low_mode = 1'b0;

  typedef enum int {
    TS_IDLE,
    TS_LOCK,
    TS_DEQ,
    TS_ANS,
    TS_LATE
  } ts_state_e;
  ts_state_e        ts_state  [NP];
  int               ts_class  [NP];
  logic      [10:0] ts_desc   [NP];
  int               ts_wait   [NP];
  int               ts_mode   [NP];
  int               disc_timer[NP];

  task automatic enqueue_now(logic [10:0] mask, entry_t e);
    enq_valid = 1'b1;
    enq_mask  = mask;
    enq_rec   = erec_of(e);
    for (int p = 0; p < NP; p++) begin
      if (mask[p]) begin
        mq[p*8+int'(e.cls)].push_back(e);
        outstanding[p]++;
      end
    end
    n_enq++;
  endtask

  // random traffic, driven just after the clock edge
  always @(posedge clk) begin
    #1;
    time_mono = time_mono + NS_PER_CYCLE;
    if (rnd_on) begin
      enq_valid = 1'b0;
      lock      = '0;
      deq_valid = '0;

      // enqueue
      if ((burst_port >= 0) || ($urandom_range(0, 99) < enq_rate)) begin
        automatic logic [10:0] room = '0;
        automatic logic [10:0] mask;
        for (int p = 0; p < NP; p++) room[p] = (outstanding[p] < port_depth(p));
        mask = (burst_port >= 0) ? (11'd1 << burst_port) : 11'($urandom);
        mask = mask & room;
        if (mask != 0)
          enqueue_now(mask, random_entry(
                      3'($urandom), $urandom_range(0, 3) == 0 ? $urandom_range(0, 60) : 0));
      end

      // transmission selection stand-in
      for (int p = 0; p < NP; p++) begin
        case (ts_state[p])
          TS_IDLE: begin
            automatic logic [7:0] vis = head_valid[p*8+:8];
            if (p != hold_port && vis != 0 && $urandom_range(0, 99) < deq_rate) begin
              automatic int c;
              do c = $urandom_range(0, 7); while (!vis[c]);
              ts_class[p] = c;
              ts_desc[p]  = head_rec[(p*8+c)*143+LQ_DREC_DESC_LSB+:11];
              ts_wait[p]  = $urandom_range(0, 3);
              ts_mode[p]  = $urandom_range(0, 99);
              if (ts_mode[p] >= 95) ts_desc[p] = ts_desc[p] ^ 11'd1;
              ts_state[p] = (ts_mode[p] >= 85 && ts_mode[p] < 95) ? TS_LATE : TS_LOCK;
            end
          end
          TS_LOCK: begin
            lock[p*8+ts_class[p]] = 1'b1;
            if (ts_wait[p] == 0) begin
              if (ts_mode[p] >= 80 && ts_mode[p] < 85) begin
                ts_state[p] = TS_IDLE;  // deselect, gate closed
              end else begin
                deq_valid[p] = 1'b1;
                deq_class[p*3+:3] = 3'(ts_class[p]);
                deq_desc[p*11+:11] = ts_desc[p];
                ts_state[p] = TS_ANS;
              end
            end else begin
              ts_wait[p]--;
            end
          end
          TS_LATE: begin
            // no lock: the head may change before the dequeue
            if (ts_wait[p] == 0) begin
              deq_valid[p] = 1'b1;
              deq_class[p*3+:3] = 3'(ts_class[p]);
              deq_desc[p*11+:11] = ts_desc[p];
              ts_state[p] = TS_ANS;
            end else begin
              ts_wait[p]--;
            end
          end
          TS_ANS: begin
            if (ts_mode[p] < 85 || ts_mode[p] >= 95) lock[p*8+ts_class[p]] = 1'b1;
            ts_state[p] = TS_IDLE;
          end
          default: ts_state[p] = TS_IDLE;
        endcase
      end

      // discard acceptance with long stalls
      for (int p = 0; p < NP; p++) begin
        if (disc_timer[p] == 0) begin
          disc_timer[p] = disc_low_mode ? $urandom_range(50, 1500) : $urandom_range(1, 20);
          disc_ready[p] = disc_low_mode ? ($urandom_range(0, 2) == 0) : 1'b1;
        end else begin
          disc_timer[p]--;
        end
        if (!disc_valid[p] && disc_ready[p] && disc_low_mode) disc_ready[p] = $urandom_range(0, 1);
        if (!disc_valid[p]) disc_ready[p] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Register access
  // ==========================================================================
  task automatic reg_access(input logic write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output logic err);
    @(posedge clk);
    #2;
    rb_req   = 1'b1;
    rb_wr    = write;
    rb_addr  = addr;
    rb_wdata = wdata;
    @(posedge clk);
    #2;
    rb_req = 1'b0;
    while (!rb_ack) begin
      @(posedge clk);
      #2;
    end
    rdata = rb_rdata;
    err   = rb_err;
  endtask

  task automatic set_bound(int q, int value);
    logic [31:0] rd;
    logic e;
    reg_access(1'b1, 12'(LQ_OQ_BOUND_BASE + 4 * q), 32'(value), rd, e);
    if (e) fail($sformatf("bound write %0d refused", q));
    bound[q] = value & 24'hFFFFFF;
  endtask

  task automatic cycles(int n);
    repeat (n) @(posedge clk);
    #2;
  endtask

  // directed inputs are set 2 ps after an edge, for the cycle that follows
  task automatic directed_enqueue(int p, int cls, int old_units, output entry_t e);
    @(posedge clk);
    #2;
    e = random_entry(3'(cls), old_units);
    enqueue_now(11'd1 << p, e);
    @(posedge clk);
    #2;
    enq_valid = 1'b0;
  endtask

  function automatic logic [10:0] head_desc(int q);
    return head_rec[q*143+LQ_DREC_DESC_LSB+:11];
  endfunction

  task automatic wait_visible(int q);
    int n = 0;
    while (!head_valid[q] && n < 50) begin
      @(posedge clk);
      #2;
      n++;
    end
    if (!head_valid[q]) fail($sformatf("queue %0d head never shown", q));
  endtask

  task automatic wait_answer(int p, output logic ack);
    @(posedge clk);
    #2;
    ack = deq_ack[p];
    if (!(deq_ack[p] ^ deq_nak[p])) fail($sformatf("port %0d: no single answer", p));
  endtask

  // ==========================================================================
  // Directed cases
  // ==========================================================================
  // DT-8: selection and dequeue in the cycle in which the registered
  // comparison first reports the head expired
  task automatic dt8(bit lock_first);
    entry_t h;
    logic ack;
    int q = 1 * 8 + 3;
    int drops = res_count[q];
    set_bound(q, 2);
    directed_enqueue(1, 3, 0, h);
    wait_visible(q);
    while (!(dt8_age_valid && dt8_age > 24'd2)) cycles(1);
    // the comparison is registered at this edge
    @(posedge clk);
    #2;
    if (!dt8_exp) fail("DT-8: comparison not registered when expected");
    lock[q] = 1'b1;
    if (!lock_first) begin
      deq_valid[1] = 1'b1;
      deq_class[1*3+:3] = 3'd3;
      deq_desc[1*11+:11] = head_desc(q);
    end
    if (lock_first) begin
      cycles(1);
      deq_valid[1] = 1'b1;
      deq_class[1*3+:3] = 3'd3;
      deq_desc[1*11+:11] = head_desc(q);
    end
    wait_answer(1, ack);
    deq_valid[1] = 1'b0;
    cycles(1);
    lock[q] = 1'b0;
    if (!ack) fail("DT-8: dequeue refused");
    if (res_count[q] != drops) fail("DT-8: residence drop counted");
    cycles(10);
    set_bound(q, 0);
  endtask

  // DT-9: a locked head passes its bound, then is deselected
  task automatic dt9();
    entry_t h;
    int q = 2 * 8 + 5;
    int release_cycle;
    set_bound(q, 2);
    directed_enqueue(2, 5, 0, h);
    wait_visible(q);
    lock[q] = 1'b1;
    while (!(h.arrival + 24'd2 < now_units())) cycles(1);
    cycles(200);
    if (res_count[q] != 0) fail("DT-9: locked head removed");
    if (!head_valid[q] || head_desc(q) != 11'(mq[q][0].desc)) fail("DT-9: locked head moved");
    release_cycle = cyc;
    lock[q] = 1'b0;
    cycles(3);
    if (res_count[q] != 1) fail("DT-9: head not removed after release");
    else if (res_cycle[q] != release_cycle)
      fail($sformatf("DT-9: removed in cycle %0d, lock released in %0d", res_cycle[q], release_cycle
           ));
    cycles(10);
    set_bound(q, 0);
  endtask

  // DT-7: the expired head is dequeued, without a lock, in its comparison
  // cycle, and the young second head must stay
  task automatic dt7();
    entry_t h1, h2;
    logic ack;
    int   q = 3 * 8 + 0;
    set_bound(q, 20);
    directed_enqueue(3, 0, 15, h1);
    directed_enqueue(3, 0, 0, h2);
    wait_visible(q);
    while (!(dt7_age_valid && dt7_age > 24'd20)) begin
      if (res_count[q] != 0) break;
      cycles(1);
    end
    @(posedge clk);
    #2;
    if (!dt7_exp) fail("DT-7: comparison not registered when expected");
    deq_valid[3] = 1'b1;
    deq_class[3*3+:3] = 3'd0;
    deq_desc[3*11+:11] = head_desc(q);
    wait_answer(3, ack);
    deq_valid[3] = 1'b0;
    if (!ack) fail("DT-7: dequeue of H1 refused");
    cycles(200);
    if (res_count[q] != 0)
      fail($sformatf("DT-7: removal in cycle %0d, H2 age %0d", res_cycle[q], age_of(h2)));
    while (res_count[q] == 0 && age_of(h2) < 40) cycles(1);
    if (res_count[q] != 1) fail("DT-7: H2 not removed after expiry");
    set_bound(q, 0);
  endtask

  // A dequeue naming a head that residence removed is refused
  task automatic dt_nak();
    entry_t h1, h2;
    logic ack;
    logic [10:0] stale;
    int q = 4 * 8 + 1;
    set_bound(q, 5);
    directed_enqueue(4, 1, 30, h1);
    directed_enqueue(4, 1, 0, h2);
    wait_visible(q);
    stale = head_desc(q);
    while (res_count[q] == 0) cycles(1);
    cycles(2);
    deq_valid[4] = 1'b1;
    deq_class[4*3+:3] = 3'd1;
    deq_desc[4*11+:11] = stale;
    wait_answer(4, ack);
    deq_valid[4] = 1'b0;
    if (ack) fail("NAK: removed head dequeued");
    wait_visible(q);
    lock[q] = 1'b1;
    deq_valid[4] = 1'b1;
    deq_desc[4*11+:11] = head_desc(q);
    wait_answer(4, ack);
    deq_valid[4] = 1'b0;
    cycles(1);
    lock[q] = 1'b0;
    if (!ack) fail("NAK: current head refused");
    set_bound(q, 0);
  endtask

  // Reset in mid-traffic, with an enqueue and a register read in the first
  // cycle after it ends
  task automatic reset_in_traffic();
    entry_t e;
    logic [31:0] rd;
    logic err;
    rnd_on = 1'b0;
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    enq_valid = 1'b0;
    lock = '0;
    deq_valid = '0;
    disc_ready = '0;
    exp_answer_v = '0;
    for (int p = 0; p < NP; p++) begin
      ts_state[p] = TS_IDLE;
      outstanding[p] = 0;
      mdisc[p].delete();
      for (int c = 0; c < 8; c++) released[p][c] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      mq[q].delete();
      bound[q] = 0;
      res_count[q] = 0;
      hidden[q] = 0;
      expired_for[q] = 0;
    end
    cycles(3);
    rst_n = 1'b1;
    e = random_entry(3'd2, 0);
    enqueue_now(11'h401, e);
    rb_req  = 1'b1;
    rb_wr   = 1'b0;
    rb_addr = 12'(LQ_OQ_BOUND_BASE + 4 * 7);
    @(posedge clk);
    #2;
    enq_valid = 1'b0;
    rb_req = 1'b0;
    while (!rb_ack) cycles(1);
    if (rb_err || rb_rdata != 32'd0) fail("bound not 0 after reset");
    reg_access(1'b0, 12'(LQ_OQ_DEPTH_BASE + 4 * 2), 32'd0, rd, err);
    if (err || rd != 32'd1) fail($sformatf("depth after reset and one enqueue reads %0d", rd));
    if (!init_done) fail("init_done low after reset in traffic");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================
  int seed = 1;
  int n_cycles = 60000;

  initial begin
    logic [31:0] rd;
    logic e;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    void'($value$plusargs("cycles=%d", n_cycles));
    // start near the wrap of the 24-bit arrival count
    time_mono = 32'h3FFF_0000;
    enq_valid = 1'b0;
    enq_mask = '0;
    enq_rec = '0;
    lock = '0;
    deq_valid = '0;
    deq_class = '0;
    deq_desc = '0;
    disc_ready = '0;
    rb_req = 1'b0;
    rb_wr = 1'b0;
    rb_addr = '0;
    rb_wdata = '0;
    exp_answer_v = '0;
    exp_answer = '0;
    for (int p = 0; p < NP; p++) begin
      ts_state[p] = TS_IDLE;
      disc_timer[p] = 0;
      outstanding[p] = 0;
      for (int c = 0; c < 8; c++) released[p][c] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      bound[q] = 0;
      res_count[q] = 0;
      hidden[q] = 0;
      expired_for[q] = 0;
      res_cycle[q] = -1;
    end
    repeat (5) @(posedge clk);
    #2;
    rst_n = 1'b1;
    cycles(2);
    if (!init_done) fail("init_done low after reset");

    // discard acceptance on for the directed cases
    disc_ready = '1;
    fork
      forever begin
        @(posedge clk);
        #3;
        if (!rnd_on) disc_ready = disc_valid;
      end
    join_none

    dt8(1'b0);
    dt8(1'b1);
    dt9();
    dt7();
    dt_nak();
    cycles(20);
    $display("directed cases done, %0d errors", errors);

    // register map
    reg_access(1'b0, 12'h600, 32'd0, rd, e);
    if (!e) fail("unmapped 0x600 accepted");
    reg_access(1'b0, 12'(LQ_OQ_BOUND_BASE + 4 * 88), 32'd0, rd, e);
    if (!e) fail("bound 88 accepted");
    reg_access(1'b0, 12'h002, 32'd0, rd, e);
    if (!e) fail("unaligned offset accepted");

    // random bounds, some none
    for (int q = 0; q < NQ; q++)
    set_bound(q, ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(3, 40));
    for (int q = 0; q < NQ; q += 7) begin
      reg_access(1'b0, 12'(LQ_OQ_BOUND_BASE + 4 * q), 32'd0, rd, e);
      if (e || rd != 32'(bound[q])) fail($sformatf("bound %0d reads %0d", q, rd));
    end

    // random traffic in phases
    rnd_on   = 1'b1;
    enq_rate = 30;
    deq_rate = 20;
    cycles(n_cycles / 8);
    reset_in_traffic();
    for (int q = 0; q < NQ; q++)
    set_bound(q, ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(3, 40));
    rnd_on = 1'b1;
    cycles(n_cycles / 8);
    disc_low_mode = 1'b1;
    cycles(n_cycles / 4);
    burst_port = 0;
    cycles(150);
    burst_port = -1;
    disc_low_mode = 1'b0;
    hold_port = 5;
    for (int c = 0; c < 8; c++) set_bound(5 * 8 + c, 0);
    enq_rate = 60;
    while (outstanding[5] < port_depth(5)) cycles(1);
    cycles(100);
    hold_port = -1;
    enq_rate  = 30;
    cycles(n_cycles / 4);

    // drain
    enq_rate = 0;
    deq_rate = 60;
    begin
      static int n = 0;
      static int busy = 1;
      while (busy && n < 400000) begin
        busy = 0;
        for (int p = 0; p < NP; p++) if (outstanding[p] != 0) busy = 1;
        cycles(1);
        n++;
      end
    end
    cycles(20);
    rnd_on = 1'b0;
    cycles(5);

    // accounting back to full
    for (int p = 0; p < NP; p++) begin
      if (outstanding[p] != 0)
        fail($sformatf("port %0d: %0d descriptors never freed", p, outstanding[p]));
      if (free_count[p] != 12'(port_depth(p)))
        fail($sformatf("port %0d free count %0d", p, free_count[p]));
      if (mdisc[p].size() != 0) fail($sformatf("port %0d: discards left", p));
    end
    for (int q = 0; q < NQ; q++) begin
      reg_access(1'b0, 12'(LQ_OQ_DEPTH_BASE + 4 * q), 32'd0, rd, e);
      if (e || rd != 32'(mq[q].size())) fail($sformatf("depth %0d reads %0d", q, rd));
      reg_access(1'b0, 12'(LQ_OQ_RES_DROPS_BASE + 4 * q), 32'd0, rd, e);
      if (e || rd != 32'(res_count[q]))
        fail($sformatf("drops %0d reads %0d, model %0d", q, rd, res_count[q]));
    end

    $display("enqueues %0d acks %0d naks %0d residence drops %0d discards %0d", n_enq, n_ack,
             n_nak, n_res, n_disc);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", errors);
    $finish;
  end

  initial begin
    #(64'd4_000_000_000);
    $display("TEST FAILED (time limit)");
    $finish;
  end

endmodule
