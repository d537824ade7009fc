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

  wire        take_ok;
  wire [10:0] take_desc;
  wire [11:0] free_count;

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

  // Descriptors held by the queues
  reg  [DEPTH-1:0] held_q;
  wire             taken = take && take_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {DEPTH{1'b0}};
    end else begin
      if (put_valid) begin
        held_q[put_desc[2:0]] <= 1'b0;
      end
      if (taken) begin
        held_q[take_desc[2:0]] <= 1'b1;
      end
    end
  end

  // Only a held descriptor is returned, and not in the cycle it is taken
  always @(*) begin
    if (put_valid) begin
      assume (put_desc < DEPTH);
      assume (held_q[put_desc[2:0]]);
    end
  end

  // Driven by the proof script from the flattened free list
  wire    [11:0] spill_count;

  integer        index;
  reg     [ 3:0] held_count;
  always @(*) begin
    held_count = 4'd0;
    for (index = 0; index < DEPTH; index = index + 1) begin
      held_count = held_count + held_q[index];
    end
  end

  // Properties
  always @(*) begin
    if (rst_n && started_q) begin
      assert (free_count == DEPTH - held_count);
      if (taken) begin
        assert (take_desc < DEPTH);
        assert (!held_q[take_desc[2:0]]);
      end
    end
  end

  // Reachability
  always @(*) begin
    cover (rst_n && held_count == DEPTH);
    cover (rst_n && taken && spill_count != 0);
  end

endmodule
