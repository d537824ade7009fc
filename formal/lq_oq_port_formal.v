// ============================================================================
// lq_oq_port_formal.v : proof harness of the queue lists
// ============================================================================

module lq_oq_port_formal (
    clk,
    rst_n,
    now_low,
    bound_on,
    enq_valid,
    enq_used,
    lock_used,
    deq_valid,
    deq_used,
    deq_desc,
    disc_ready
);

  `include "lq_defs.vh"

  localparam integer DEPTH = 4;
  localparam integer USED = 2;
  localparam integer NQ = LQ_NCLASS;
  localparam integer SEQ_W = 4;

  input wire clk;
  input wire rst_n;
  input wire [1:0] now_low;
  input wire [USED-1:0] bound_on;
  input wire enq_valid;
  input wire enq_used;
  input wire [USED-1:0] lock_used;
  input wire deq_valid;
  input wire deq_used;
  input wire [LQ_DESC_W-1:0] deq_desc;
  input wire disc_ready;

  wire [          NQ-1:0] head_valid;
  wire [NQ*LQ_DREC_W-1:0] head_rec;
  wire                    deq_ack;
  wire                    deq_nak;
  wire                    free_valid;
  wire [             2:0] free_class;
  wire                    disc_valid;
  wire [            27:0] disc_rec;
  wire [       NQ*12-1:0] depth;
  wire [       NQ*32-1:0] drops;
  wire                    drop_event;

  // Only the first two classes carry traffic. The other six stay empty and
  // unlocked, which leaves the shared RAM schedule and free list unchanged.
  wire [  LQ_CLASS_W-1:0] enq_class = {{(LQ_CLASS_W - 1) {1'b0}}, enq_used};
  wire [  LQ_CLASS_W-1:0] deq_class = {{(LQ_CLASS_W - 1) {1'b0}}, deq_used};
  wire [          NQ-1:0] lock = {{(NQ - USED) {1'b0}}, lock_used};

  // Records carry only the class and a sequence number per class in the
  // first-chunk field. Every other field is zero, so that its flops fold away.
  reg  [       SEQ_W-1:0] sent_q                                            [0:NQ-1];
  reg  [       SEQ_W-1:0] expect_q                                          [0:NQ-1];
  reg  [   LQ_EREC_W-1:0] enq_rec;

  always @(*) begin
    enq_rec = {LQ_EREC_W{1'b0}};
    enq_rec[LQ_EREC_CLASS_LSB+:LQ_CLASS_W] = enq_class;
    enq_rec[LQ_EREC_FIRST_LSB+:SEQ_W] = sent_q[enq_class];
  end

  // With every arrival time zero, a head expires once now passes 1 and its
  // class has a bound of 1.
  wire    [   LQ_ARRIVAL_W-1:0] now = {{(LQ_ARRIVAL_W - 2) {1'b0}}, now_low};
  reg     [NQ*LQ_ARRIVAL_W-1:0] bound;
  integer                       class_index;

  always @(*) begin
    bound = {(NQ * LQ_ARRIVAL_W) {1'b0}};
    for (class_index = 0; class_index < USED; class_index = class_index + 1) begin
      bound[class_index*LQ_ARRIVAL_W] = bound_on[class_index];
    end
  end

  lq_oq_port #(
      .PORT (0),
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .now       (now),
      .bound     (bound),
      .enq_offer (enq_valid),
      .enq_select(1'b1),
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
      .depth     (depth),
      .drops     (drops),
      .drop_event(drop_event)
  );

  // Starts in reset
  reg started_q;
  initial started_q = 1'b0;
  always @(posedge clk) started_q <= 1'b1;
  always @(*) begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // Driven by the proof script from the flattened unit
  wire        alloc_ok;
  wire [11:0] free_count;
  wire [NQ-1:0] res_drop;
  wire        out_valid;
  wire        pop_valid;
  wire        pend_valid;
  wire [11:0] stack_count;

  // The queue manager enqueues only with a free descriptor
  always @(*) begin
    if (enq_valid) begin
      assume (alloc_ok);
    end
  end

  // ==========================================================================
  // Removals
  // ==========================================================================
  reg     [       NQ-1:0] removed;
  reg     [    SEQ_W-1:0] head_seq     [0:NQ-1];
  reg     [LQ_DESC_W-1:0] head_desc    [0:NQ-1];
  reg     [         15:0] queued_total;
  integer                 queue;

  always @(*) begin
    queued_total = 16'd0;
    for (queue = 0; queue < NQ; queue = queue + 1) begin
      head_seq[queue] = head_rec[queue*LQ_DREC_W+LQ_DREC_FIRST_LSB+:SEQ_W];
      head_desc[queue] = head_rec[queue*LQ_DREC_W+LQ_DREC_DESC_LSB+:LQ_DESC_W];
      removed[queue]   = res_drop[queue] ||
          (deq_valid && deq_class == queue && head_valid[queue] && head_desc[queue] == deq_desc);
      queued_total = queued_total + depth[queue*12+:12];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (queue = 0; queue < NQ; queue = queue + 1) begin
        sent_q[queue]   <= {SEQ_W{1'b0}};
        expect_q[queue] <= {SEQ_W{1'b0}};
      end
    end else begin
      for (queue = 0; queue < NQ; queue = queue + 1) begin
        if (enq_valid && enq_class == queue) begin
          sent_q[queue] <= sent_q[queue] + 1'b1;
        end
        if (removed[queue]) begin
          expect_q[queue] <= expect_q[queue] + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  integer check;
  always @(*) begin
    check = 0;
    if (rst_n && started_q) begin
      for (check = 0; check < NQ; check = check + 1) begin
        // Order kept, nothing skipped
        if (removed[check]) begin
          assert (head_seq[check] == expect_q[check]);
        end

        // Nothing lost or duplicated
        assert (depth[check*12+:12] == {{(12 - SEQ_W) {1'b0}}, sent_q[check] - expect_q[check]});
        if (head_valid[check]) begin
          assert (depth[check*12+:12] != 12'd0);
        end
      end

      // Descriptors conserved
      assert (free_count + queued_total + out_valid + pop_valid + stack_count + free_valid +
              pend_valid == DEPTH);
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    cover (rst_n && free_count == 0);
    cover (rst_n && removed[1] && head_seq[1] == 3);
    cover (rst_n && stack_count == 2);
  end

endmodule
