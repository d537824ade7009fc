// ============================================================================
// lq_oq_free_formal.v : proof harness of the descriptor free list
// ============================================================================

module lq_oq_free_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        put_valid,
    input wire [10:0] put_desc,
    input wire        take
);

  localparam integer DEPTH = 8;
  localparam integer PTR_W = 3;
  localparam integer DESC_W = 11;
  localparam integer STACK = 4;
  localparam integer WAIT_LIMIT = 2;

  wire              take_ok;
  wire [DESC_W-1:0] take_desc;
  wire [      11:0] free_count;

  lq_oq_free #(
      .DEPTH(DEPTH)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .put_valid (put_valid),
      .put_desc  (put_desc),
      .take      (take),
      .take_ok   (take_ok),
      .take_desc (take_desc),
      .free_count(free_count)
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

  // ==========================================================================
  // Environment
  // ==========================================================================
  reg  [DEPTH-1:0] held_q;
  wire             taken = take && take_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {DEPTH{1'b0}};
    end else begin
      if (put_valid) begin
        held_q[put_desc[PTR_W-1:0]] <= 1'b0;
      end
      if (taken) begin
        held_q[take_desc[PTR_W-1:0]] <= 1'b1;
      end
    end
  end

  // Only a held descriptor comes back, and not in the cycle it is taken
  always @(*) begin
    if (put_valid) begin
      assume (put_desc < DEPTH);
      assume (held_q[put_desc[PTR_W-1:0]]);
    end
  end

  // ==========================================================================
  // Free list state
  // ==========================================================================
  // Driven by the proof script from the flattened and memory-mapped unit
  wire    [            11:0] bump_count;
  wire    [             2:0] stack_depth;
  wire                       refill_pending;
  wire    [       PTR_W-1:0] spill_rd_ptr;
  wire    [       PTR_W-1:0] spill_wr_ptr;
  wire    [            11:0] spill_count;
  wire    [STACK*DESC_W-1:0] stack_words;
  wire    [DEPTH*DESC_W-1:0] spill_words;
  wire    [      DESC_W-1:0] spill_rdata;

  // Places of each descriptor
  integer                    value;
  integer                    slot;
  reg     [             3:0] places         [0:DEPTH-1];
  reg     [             3:0] held_count;
  reg     [             4:0] listed_count;
  reg     [       PTR_W-1:0] spill_addr;

  always @(*) begin
    held_count   = 4'd0;
    listed_count = 5'd0;
    for (value = 0; value < DEPTH; value = value + 1) begin
      places[value] = {3'd0, held_q[value]};
      if (bump_count <= value) begin
        places[value] = places[value] + 4'd1;
      end
      for (slot = 0; slot < STACK; slot = slot + 1) begin
        if (slot < stack_depth && stack_words[slot*DESC_W+:DESC_W] == value) begin
          places[value] = places[value] + 4'd1;
        end
      end
      if (refill_pending && spill_rdata == value) begin
        places[value] = places[value] + 4'd1;
      end
      for (slot = 0; slot < DEPTH; slot = slot + 1) begin
        spill_addr = slot[PTR_W-1:0] - spill_rd_ptr;
        if (spill_addr < spill_count && spill_words[slot*DESC_W+:DESC_W] == value) begin
          places[value] = places[value] + 4'd1;
        end
      end
      held_count = held_count + held_q[value];
    end
    listed_count = (DEPTH - bump_count[4:0]) + {2'd0, stack_depth} + {4'd0, refill_pending} +
        spill_count[4:0];
  end

  // Consecutive refused takes while descriptors are free
  reg [1:0] refused_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      refused_q <= 2'd0;
    end else if (!take_ok && free_count != 12'd0 && refused_q != 2'd3) begin
      refused_q <= refused_q + 2'd1;
    end else if (take_ok || free_count == 12'd0) begin
      refused_q <= 2'd0;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always @(*) begin
    if (rst_n && started_q) begin
      assert (free_count == DEPTH - held_count);
      if (taken) begin
        assert (take_desc < DEPTH);
        assert (!held_q[take_desc[PTR_W-1:0]]);
      end
      assert (refused_q <= WAIT_LIMIT);
    end
  end

  // Helper invariants: every descriptor sits in exactly one place
  integer check;
  always @(*) begin
    check = 0;
    if (rst_n && started_q) begin
      assert (bump_count <= DEPTH);
      assert (stack_depth <= STACK);
      assert (spill_count <= DEPTH - STACK);
      assert (stack_depth + refill_pending <= STACK);
      assert (spill_wr_ptr == spill_rd_ptr + spill_count[PTR_W-1:0]);
      assert (listed_count + held_count == DEPTH);
      if (refused_q != 2'd0 && !take_ok && free_count != 12'd0) begin
        assert (refill_pending);
      end
      for (check = 0; check < DEPTH; check = check + 1) begin
        assert (places[check] == 4'd1);
      end
    end
  end

  // ==========================================================================
  // Reachability
  // ==========================================================================
  always @(*) begin
    cover (rst_n && held_count == DEPTH);
    cover (rst_n && taken && spill_count != 0);
    cover (rst_n && spill_count == DEPTH - STACK);
  end

endmodule
