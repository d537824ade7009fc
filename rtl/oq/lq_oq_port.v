// ============================================================================
// lq_oq_port.v : eight linked-list queues of one egress port
// ============================================================================

module lq_oq_port #(
    parameter integer PORT  = 0,
    parameter integer DEPTH = 1024
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [     23:0] now,
    input  wire [ 8*24-1:0] bound,
    input  wire             enq_offer,
    input  wire             enq_select,
    input  wire [    129:0] enq_rec,
    output wire [      7:0] head_valid,
    output wire [8*143-1:0] head_rec,
    input  wire [      7:0] lock,
    input  wire             deq_valid,
    input  wire [      2:0] deq_class,
    input  wire [     10:0] deq_desc,
    output reg              deq_ack,
    output reg              deq_nak,
    output reg              free_valid,
    output reg  [      2:0] free_class,
    output wire             disc_valid,
    input  wire             disc_ready,
    output wire [     27:0] disc_rec,
    output wire [ 8*12-1:0] depth,
    output wire [ 8*32-1:0] drops,
    output wire             drop_event
);

  `include "lq_defs.vh"

  // ==========================================================================
  // Geometry
  // ==========================================================================
  localparam integer NQ = LQ_NCLASS;
  localparam integer DW = LQ_DESC_W;
  localparam integer CW = 12;
  localparam integer AW = LQ_ARRIVAL_W;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer HAS_ITIME = (PORT == LQ_PORT_HOST) ? 1 : 0;

  // Stored word: descriptor record bits below ITIME, tag count, ITIME on the
  // host port only
  localparam integer LO_W = LQ_DREC_ITIME_LSB;
  localparam integer NTAGS_LSB = LO_W;
  localparam integer DE_BIT = LO_W + 2;
  localparam integer ITIME_LSB = LO_W + 3;
  localparam integer RW = LO_W + 3 + HAS_ITIME * LQ_ITIME_W;

  localparam [CW-1:0] COUNT_ONE = {{(CW - 1) {1'b0}}, 1'b1};
  localparam [CW-1:0] COUNT_ZERO = {CW{1'b0}};

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function [NQ-1:0] round_robin_pick;
    input [NQ-1:0] req;
    input [2:0] last;
    integer k;
    reg [2:0] index;
    reg found;
    begin
      round_robin_pick = {NQ{1'b0}};
      found = 1'b0;
      for (k = 1; k <= NQ; k = k + 1) begin
        index = last + k[2:0];
        if (!found && req[index]) begin
          round_robin_pick[index] = 1'b1;
          found                   = 1'b1;
        end
      end
    end
  endfunction

  function [2:0] onehot_index;
    input [NQ-1:0] hot;
    integer k;
    begin
      onehot_index = 3'd0;
      for (k = 0; k < NQ; k = k + 1) begin
        if (hot[k]) begin
          onehot_index = onehot_index | k[2:0];
        end
      end
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  // Per queue: head and next head in flops, the first descriptor not yet
  // fetched, the tail, the frame count and the frames left in RAM only.
  reg [NQ-1:0] head_valid_q;
  reg [NQ-1:0] next_valid_q;
  reg [NQ*RW-1:0] head_word_q;
  reg [NQ*RW-1:0] next_word_q;
  reg [NQ*DW-1:0] head_desc_q;
  reg [NQ*DW-1:0] next_desc_q;
  reg [NQ*DW-1:0] ram_first_q;
  reg [NQ*DW-1:0] tail_desc_q;
  reg [NQ*CW-1:0] count_q;
  reg [NQ*CW-1:0] ram_count_q;

  // fetch in flight
  reg fetch_valid_q;
  reg [2:0] fetch_queue_q;
  reg [DW-1:0] fetch_desc_q;
  reg [2:0] fetch_ptr_q;

  // residence pipeline
  reg [NQ*AW-1:0] age_q;
  reg [NQ*DW-1:0] age_desc_q;
  reg [NQ-1:0] age_valid_q;
  reg [NQ-1:0] expired_q;
  reg [NQ*DW-1:0] expired_desc_q;
  reg [2:0] res_ptr_q;

  // discard list: output entry and a stack linked through the link RAM
  reg out_valid_q;
  reg [DW-1:0] out_desc_q;
  reg [LQ_DISC_W-1:0] out_rec_q;
  reg shown_q;
  reg [DW-1:0] stack_top_q;
  reg [CW-1:0] stack_count_q;
  reg pop_valid_q;
  reg [DW-1:0] pop_desc_q;

  // frees
  reg pend_valid_q;
  reg [DW-1:0] pend_desc_q;
  reg [2:0] pend_class_q;
  reg [DW-1:0] free_desc_q;

  wire [RW-1:0] rec_rdata;
  wire [DW-1:0] link_rdata;
  wire [DW-1:0] alloc_desc;
  // verilator lint_off UNUSEDSIGNAL
  // Read by the bound checker only
  wire alloc_ok;
  wire [11:0] free_count;
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Enqueue word and tag edit
  // ==========================================================================
  wire [LQ_CLASS_W-1:0] enq_class = enq_rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W];
  wire [1:0] enq_ntags = enq_rec[LQ_EREC_NTAGS_LSB+:2];
  wire enq_untag = enq_rec[LQ_EREC_UNTAG_LSB+PORT];
  wire [LQ_LEN_W-1:0] enq_len = enq_rec[LQ_EREC_LEN_LSB+:LQ_LEN_W];
  wire enq_tagged = (enq_ntags != 2'd0);
  wire [ LQ_EDIT_W-1:0] enq_edit = (enq_untag && enq_tagged) ? LQ_EDIT_REMOVE :
                                   (!enq_untag && !enq_tagged) ? LQ_EDIT_INSERT : LQ_EDIT_KEEP;
  wire [LQ_LEN_W-1:0] tag_len = LQ_TAG_BYTES[LQ_LEN_W-1:0];
  wire [  LQ_LEN_W-1:0] enq_egress_len = (enq_edit == LQ_EDIT_REMOVE) ? enq_len - tag_len :
                                   (enq_edit == LQ_EDIT_INSERT) ? enq_len + tag_len : enq_len;

  reg [ITIME_LSB-1:0] enq_low;
  wire [RW-1:0] enq_word;

  always @* begin
    enq_low = {ITIME_LSB{1'b0}};
    enq_low[LQ_DREC_FIRST_LSB+:LQ_CHUNK_W] = enq_rec[LQ_EREC_FIRST_LSB+:LQ_CHUNK_W];
    enq_low[LQ_DREC_CCNT_LSB+:LQ_CCNT_W] = enq_rec[LQ_EREC_CCNT_LSB+:LQ_CCNT_W];
    enq_low[LQ_DREC_LEN_LSB+:LQ_LEN_W] = enq_len;
    enq_low[LQ_DREC_ELEN_LSB+:LQ_LEN_W] = enq_egress_len;
    enq_low[LQ_DREC_COPIES_LSB+:LQ_COPIES_W] = enq_rec[LQ_EREC_COPIES_LSB+:LQ_COPIES_W];
    enq_low[LQ_DREC_CLASS_LSB+:LQ_CLASS_W] = enq_class;
    enq_low[LQ_DREC_INPORT_LSB+:LQ_PORT_W] = enq_rec[LQ_EREC_INPORT_LSB+:LQ_PORT_W];
    enq_low[LQ_DREC_ARRIVAL_LSB+:AW] = enq_rec[LQ_EREC_ARRIVAL_LSB+:AW];
    enq_low[LQ_DREC_EDIT_LSB+:LQ_EDIT_W] = enq_edit;
    enq_low[LQ_DREC_VID_LSB+:LQ_VID_W] = enq_rec[LQ_EREC_VID_LSB+:LQ_VID_W];
    enq_low[LQ_DREC_PCP_LSB+:3] = enq_rec[LQ_EREC_PCP_LSB+:3];
    enq_low[LQ_DREC_DEI_BIT] = enq_rec[LQ_EREC_DEI_BIT];
    enq_low[LQ_DREC_PTP_BIT] = enq_rec[LQ_EREC_PTP_BIT];
    enq_low[NTAGS_LSB+:2] = enq_ntags;
    enq_low[DE_BIT] = enq_rec[LQ_EREC_DE_BIT];
  end

  generate
    if (HAS_ITIME != 0) begin : g_itime
      assign enq_word = {enq_rec[LQ_EREC_ITIME_LSB+:LQ_ITIME_W], enq_low};
    end else begin : g_no_itime
      assign enq_word = enq_low;
    end
  endgenerate

  // ==========================================================================
  // Head-removal requests
  // ==========================================================================
  // A dequeue goes first and blocks a residence removal of its queue in the
  // same cycle, whether it hits or not. A lock blocks it as well.
  wire    [DW-1:0] deq_head = head_desc_q[deq_class*DW+:DW];
  wire             deq_hit = deq_valid && head_valid_q[deq_class] && (deq_head == deq_desc);
  wire    [NQ-1:0] deq_onehot = {{(NQ - 1) {1'b0}}, 1'b1} << deq_class;
  wire    [NQ-1:0] deq_take = deq_hit ? deq_onehot : {NQ{1'b0}};
  wire    [NQ-1:0] deq_block = deq_valid ? deq_onehot : {NQ{1'b0}};

  reg     [NQ-1:0] res_req;
  reg     [NQ-1:0] fetch_need;
  integer          q;

  always @* begin
    for (q = 0; q < NQ; q = q + 1) begin
      res_req[q] = expired_q[q] && head_valid_q[q] && (expired_desc_q[q*DW+:DW] == head_desc_q[q*DW+:DW]) &&
                   !lock[q] && !deq_block[q];
      fetch_need[q] = (ram_count_q[q*CW+:CW] != COUNT_ZERO) && !next_valid_q[q] &&
                      !(fetch_valid_q && (fetch_queue_q == q[2:0]));
    end
  end

  // ==========================================================================
  // RAM schedule: enqueue, fetch, residence push, discard pop
  // ==========================================================================
  wire enq_valid = enq_offer && enq_select;
  wire enq_go = enq_valid;
  wire [NQ-1:0] fetch_pick = round_robin_pick(fetch_need, fetch_ptr_q);
  wire fetch_go = !enq_go && (fetch_need != {NQ{1'b0}});
  wire [2:0] fetch_index = onehot_index(fetch_pick);
  wire [DW-1:0] fetch_addr = ram_first_q[fetch_index*DW+:DW];

  wire [NQ-1:0] res_pick = round_robin_pick(res_req, res_ptr_q);
  wire [2:0] res_index = onehot_index(res_pick);
  wire [DW-1:0] res_desc = head_desc_q[res_index*DW+:DW];
  wire [LQ_CHUNK_W-1:0] res_first = head_word_q[res_index*RW+LQ_DREC_FIRST_LSB+:LQ_CHUNK_W];
  wire [LQ_CCNT_W-1:0] res_ccnt = head_word_q[res_index*RW+LQ_DREC_CCNT_LSB+:LQ_CCNT_W];
  wire [LQ_COPIES_W-1:0] res_copies = head_word_q[res_index*RW+LQ_DREC_COPIES_LSB+:LQ_COPIES_W];
  wire disc_direct = !out_valid_q && !pop_valid_q;
  wire disc_push_ok = !enq_go && !fetch_go && !pop_valid_q;
  wire res_ok = (res_req != {NQ{1'b0}}) && (disc_direct || disc_push_ok);
  wire [NQ-1:0] res_take = res_ok ? res_pick : {NQ{1'b0}};
  wire push_go = res_ok && !disc_direct;
  wire pop_go = !enq_go && !fetch_go && !res_ok && (stack_count_q != COUNT_ZERO) && !out_valid_q && !pop_valid_q;

  wire enq_link = enq_go && (count_q[enq_class*CW+:CW] != COUNT_ZERO);
  wire [PTR_W-1:0] enq_tail = tail_desc_q[enq_class*DW+:PTR_W];

  wire [PTR_W-1:0] rec_addr = enq_go ? alloc_desc[PTR_W-1:0] :
                              (fetch_go ? fetch_addr[PTR_W-1:0] : stack_top_q[PTR_W-1:0]);
  wire [PTR_W-1:0] link_addr = enq_go ? enq_tail :
                               (fetch_go ? fetch_addr[PTR_W-1:0] :
                               (push_go ? res_desc[PTR_W-1:0] : stack_top_q[PTR_W-1:0]));
  wire [DW-1:0] link_wdata = enq_go ? alloc_desc : stack_top_q;

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(RW)
  ) u_rec (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enq_go || fetch_go || pop_go),
      .we   (enq_go),
      .addr (rec_addr),
      .wdata(enq_word),
      .rdata(rec_rdata)
  );

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(DW)
  ) u_link (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (enq_link || fetch_go || push_go || pop_go),
      .we   (enq_link || push_go),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  // ==========================================================================
  // Free list
  // ==========================================================================
  lq_oq_free #(
      .DEPTH(DEPTH)
  ) u_free (
      .clk       (clk),
      .rst_n     (rst_n),
      .put_valid (free_valid),
      .put_desc  (free_desc_q),
      .take      (enq_go),
      .take_ok   (alloc_ok),
      .take_desc (alloc_desc),
      .free_count(free_count)
  );

  // ==========================================================================
  // Queue update
  // ==========================================================================
  // Order within a cycle: head removal, fetched word, enqueued word. An
  // enqueue goes straight into the flops only when nothing of the queue is
  // in RAM or in flight.
  reg [NQ-1:0] head_valid_d;
  reg [NQ-1:0] next_valid_d;
  reg [NQ*RW-1:0] head_word_d;
  reg [NQ*RW-1:0] next_word_d;
  reg [NQ*DW-1:0] head_desc_d;
  reg [NQ*DW-1:0] next_desc_d;
  reg [NQ*DW-1:0] ram_first_d;
  reg [NQ*DW-1:0] tail_desc_d;
  reg [NQ*CW-1:0] count_d;
  reg [NQ*CW-1:0] ram_count_d;
  reg fetch_return;
  reg enq_here;
  reg bypass;
  reg fetch_issue;
  reg [CW-1:0] ram_count_now;

  always @* begin
    head_valid_d    = head_valid_q;
    next_valid_d    = next_valid_q;
    head_word_d  = head_word_q;
    next_word_d  = next_word_q;
    head_desc_d = head_desc_q;
    next_desc_d = next_desc_q;
    ram_first_d = ram_first_q;
    tail_desc_d = tail_desc_q;
    count_d   = count_q;
    ram_count_d    = ram_count_q;
    for (q = 0; q < NQ; q = q + 1) begin
      ram_count_now = ram_count_q[q*CW+:CW];
      fetch_return  = fetch_valid_q && (fetch_queue_q == q[2:0]);
      enq_here      = enq_go && (enq_class == q[2:0]);
      fetch_issue   = fetch_go && fetch_pick[q];

      // removal
      if (deq_take[q] || res_take[q]) begin
        head_valid_d[q]       = next_valid_q[q];
        head_word_d[q*RW+:RW] = next_word_q[q*RW+:RW];
        head_desc_d[q*DW+:DW] = next_desc_q[q*DW+:DW];
        next_valid_d[q]       = 1'b0;
        count_d[q*CW+:CW]     = count_d[q*CW+:CW] - COUNT_ONE;
      end

      // fetched word
      if (fetch_return) begin
        if (!head_valid_d[q]) begin
          head_valid_d[q]       = 1'b1;
          head_word_d[q*RW+:RW] = rec_rdata;
          head_desc_d[q*DW+:DW] = fetch_desc_q;
        end else begin
          next_valid_d[q]       = 1'b1;
          next_word_d[q*RW+:RW] = rec_rdata;
          next_desc_d[q*DW+:DW] = fetch_desc_q;
        end
      end

      // enqueued word
      bypass = enq_here && (ram_count_now == COUNT_ZERO) && !fetch_return && !next_valid_d[q];
      if (bypass) begin
        if (!head_valid_d[q]) begin
          head_valid_d[q]       = 1'b1;
          head_word_d[q*RW+:RW] = enq_word;
          head_desc_d[q*DW+:DW] = alloc_desc;
        end else begin
          next_valid_d[q]       = 1'b1;
          next_word_d[q*RW+:RW] = enq_word;
          next_desc_d[q*DW+:DW] = alloc_desc;
        end
      end
      if (enq_here) begin
        tail_desc_d[q*DW+:DW] = alloc_desc;
        count_d[q*CW+:CW] = count_d[q*CW+:CW] + COUNT_ONE;
      end

      // first descriptor left in RAM
      if (fetch_return && (ram_count_now != COUNT_ZERO)) begin
        ram_first_d[q*DW+:DW] = link_rdata;
      end else if (enq_here && !bypass && (ram_count_now == COUNT_ZERO)) begin
        ram_first_d[q*DW+:DW] = alloc_desc;
      end
      ram_count_d[q*CW+:CW] = ram_count_now - {{(CW - 1) {1'b0}}, fetch_issue} + {{(CW - 1) {1'b0}}, enq_here && !bypass};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_valid_q  <= {NQ{1'b0}};
      next_valid_q  <= {NQ{1'b0}};
      head_word_q   <= {(NQ * RW) {1'b0}};
      next_word_q   <= {(NQ * RW) {1'b0}};
      head_desc_q   <= {(NQ * DW) {1'b0}};
      next_desc_q   <= {(NQ * DW) {1'b0}};
      ram_first_q   <= {(NQ * DW) {1'b0}};
      tail_desc_q   <= {(NQ * DW) {1'b0}};
      count_q       <= {(NQ * CW) {1'b0}};
      ram_count_q   <= {(NQ * CW) {1'b0}};
      fetch_valid_q <= 1'b0;
      fetch_queue_q <= 3'd0;
      fetch_desc_q  <= {DW{1'b0}};
      fetch_ptr_q   <= 3'd7;
    end else begin
      head_valid_q  <= head_valid_d;
      next_valid_q  <= next_valid_d;
      head_word_q   <= head_word_d;
      next_word_q   <= next_word_d;
      head_desc_q   <= head_desc_d;
      next_desc_q   <= next_desc_d;
      ram_first_q   <= ram_first_d;
      tail_desc_q   <= tail_desc_d;
      count_q       <= count_d;
      ram_count_q   <= ram_count_d;
      fetch_valid_q <= fetch_go;
      if (fetch_go) begin
        fetch_queue_q <= fetch_index;
        fetch_desc_q  <= fetch_addr;
        fetch_ptr_q   <= fetch_index;
      end
    end
  end

  // ==========================================================================
  // Residence comparison
  // ==========================================================================
  // Two stages, each result carried with the descriptor it was made for.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_q          <= {(NQ * AW) {1'b0}};
      age_desc_q     <= {(NQ * DW) {1'b0}};
      age_valid_q    <= {NQ{1'b0}};
      expired_q      <= {NQ{1'b0}};
      expired_desc_q <= {(NQ * DW) {1'b0}};
      res_ptr_q      <= 3'd7;
    end else begin
      for (q = 0; q < NQ; q = q + 1) begin
        age_q[q*AW+:AW] <= now - head_word_q[q*RW+LQ_DREC_ARRIVAL_LSB+:AW];
        age_desc_q[q*DW+:DW] <= head_desc_q[q*DW+:DW];
        age_valid_q[q] <= head_valid_q[q];
        expired_q[q] <= age_valid_q[q] && (bound[q*AW+:AW] != {AW{1'b0}}) &&
                    (age_q[q*AW+:AW] > bound[q*AW+:AW]);
        expired_desc_q[q*DW+:DW] <= age_desc_q[q*DW+:DW];
      end
      if (res_ok) begin
        res_ptr_q <= res_index;
      end
    end
  end

  // ==========================================================================
  // Discard list
  // ==========================================================================
  // The output entry is offered only while no free is pending, so that its
  // acceptance can always be returned. Once offered it stays until taken.
  wire disc_take = disc_valid && disc_ready;
  assign disc_valid = out_valid_q && (shown_q || !pend_valid_q);
  assign disc_rec   = out_rec_q;

  wire [LQ_DISC_W-1:0] res_disc = {res_index, res_copies, res_ccnt, res_first};
  wire [LQ_DISC_W-1:0] pop_disc = {
    rec_rdata[LQ_DREC_CLASS_LSB+:LQ_CLASS_W],
    rec_rdata[LQ_DREC_COPIES_LSB+:LQ_COPIES_W],
    rec_rdata[LQ_DREC_CCNT_LSB+:LQ_CCNT_W],
    rec_rdata[LQ_DREC_FIRST_LSB+:LQ_CHUNK_W]
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q   <= 1'b0;
      out_desc_q    <= {DW{1'b0}};
      out_rec_q     <= {LQ_DISC_W{1'b0}};
      shown_q       <= 1'b0;
      stack_top_q   <= {DW{1'b0}};
      stack_count_q <= COUNT_ZERO;
      pop_valid_q   <= 1'b0;
      pop_desc_q    <= {DW{1'b0}};
    end else begin
      shown_q <= disc_valid && !disc_ready;
      pop_valid_q <= pop_go;
      if (disc_take) begin
        out_valid_q <= 1'b0;
      end
      if (res_ok && disc_direct) begin
        out_valid_q <= 1'b1;
        out_desc_q  <= res_desc;
        out_rec_q   <= res_disc;
      end
      if (push_go) begin
        stack_top_q   <= res_desc;
        stack_count_q <= stack_count_q + COUNT_ONE;
      end
      if (pop_go) begin
        stack_count_q <= stack_count_q - COUNT_ONE;
        pop_desc_q <= stack_top_q;
      end
      if (pop_valid_q) begin
        out_valid_q <= 1'b1;
        out_desc_q  <= pop_desc_q;
        out_rec_q   <= pop_disc;
        stack_top_q <= link_rdata;
      end
    end
  end

  // ==========================================================================
  // Answers and frees
  // ==========================================================================
  // A dequeue and a discard acceptance can free two descriptors in one
  // cycle. The second waits in the pending register.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      deq_ack      <= 1'b0;
      deq_nak      <= 1'b0;
      free_valid   <= 1'b0;
      free_class   <= 3'd0;
      free_desc_q  <= {DW{1'b0}};
      pend_valid_q <= 1'b0;
      pend_desc_q  <= {DW{1'b0}};
      pend_class_q <= 3'd0;
    end else begin
      deq_ack    <= deq_hit;
      deq_nak    <= deq_valid && !deq_hit;
      free_valid <= pend_valid_q || deq_hit || disc_take;
      if (pend_valid_q) begin
        free_desc_q <= pend_desc_q;
        free_class  <= pend_class_q;
      end else if (deq_hit) begin
        free_desc_q <= deq_head;
        free_class  <= deq_class;
      end else if (disc_take) begin
        free_desc_q <= out_desc_q;
        free_class  <= out_rec_q[LQ_DISC_CLASS_LSB+:LQ_CLASS_W];
      end
      pend_valid_q <= (pend_valid_q && (deq_hit || disc_take)) || (deq_hit && disc_take);
      if (pend_valid_q && deq_hit) begin
        pend_desc_q  <= deq_head;
        pend_class_q <= deq_class;
      end else if (disc_take) begin
        pend_desc_q  <= out_desc_q;
        pend_class_q <= out_rec_q[LQ_DISC_CLASS_LSB+:LQ_CLASS_W];
      end
    end
  end

  // ==========================================================================
  // Residence drop counters
  // ==========================================================================
  reg [NQ*32-1:0] drops_q;
  reg             drop_event_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drops_q      <= {(NQ * 32) {1'b0}};
      drop_event_q <= 1'b0;
    end else begin
      for (q = 0; q < NQ; q = q + 1) begin
        if (res_take[q]) begin
          drops_q[q*32+:32] <= drops_q[q*32+:32] + 32'd1;
        end
      end
      drop_event_q <= (res_take != {NQ{1'b0}});
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign head_valid = head_valid_q;
  assign depth = count_q;
  assign drops = drops_q;
  assign drop_event = drop_event_q;

  genvar g;
  generate
    for (g = 0; g < NQ; g = g + 1) begin : g_head
      wire [LQ_ITIME_W-1:0] itime;
      if (HAS_ITIME != 0) begin : g_itime
        assign itime = head_word_q[g*RW+ITIME_LSB+:LQ_ITIME_W];
      end else begin : g_zero
        assign itime = {LQ_ITIME_W{1'b0}};
      end
      assign head_rec[g*LQ_DREC_W+:LQ_DREC_W] = {
        head_word_q[g*RW+DE_BIT], head_word_q[g*RW+NTAGS_LSB+:2], head_desc_q[g*DW+:DW], itime, head_word_q[g*RW+:LO_W]
      };
    end
  endgenerate

endmodule
