// ============================================================================
// lq_oq_free.v : descriptor free list of one port
// ============================================================================

module lq_oq_free #(
    parameter integer DEPTH = 1024
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        put_valid,
    input  wire [10:0] put_desc,
    input  wire        take,
    output wire        take_ok,
    output wire [10:0] take_desc,
    output wire [11:0] free_count
);

  `include "lq_defs.vh"

  localparam integer CNT_W = 12;
  localparam integer PTR_W = $clog2(DEPTH);
  localparam integer STACK = 4;
  localparam [2:0] STACK_FULL = 3'd4;
  localparam [2:0] REFILL_MAX = 3'd2;
  localparam [CNT_W-1:0] DEPTH_CNT = DEPTH[CNT_W-1:0];

  // ==========================================================================
  // State
  // ==========================================================================
  // Never-used descriptors come from the bump counter, so no RAM sweep is
  // needed after reset. Freed ones go to a four-entry stack in flops and
  // spill to the RAM only while the stack is full.
  reg  [    CNT_W-1:0] bump_q;
  reg  [LQ_DESC_W-1:0] stack_q                                          [0:STACK-1];
  reg  [          2:0] depth_q;
  reg                  refill_q;
  reg  [    PTR_W-1:0] wr_ptr_q;
  reg  [    PTR_W-1:0] rd_ptr_q;
  reg  [    CNT_W-1:0] spill_q;

  wire [LQ_DESC_W-1:0] spill_rdata;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  wire                 from_stack = (depth_q != 3'd0);
  wire                 from_bump = !from_stack && (bump_q != DEPTH_CNT);

  assign take_ok   = from_stack || from_bump;
  assign take_desc = from_stack ? stack_q[depth_q[1:0]-2'd1] : bump_q[LQ_DESC_W-1:0];

  wire take_stack = take && from_stack;
  wire take_bump = take && from_bump;

  // ==========================================================================
  // Return path
  // ==========================================================================
  wire [2:0] reserved = depth_q + {2'd0, refill_q};
  wire put_stack = put_valid && (reserved != STACK_FULL);
  wire put_spill = put_valid && (reserved == STACK_FULL);
  wire refill = !put_spill && (spill_q != {CNT_W{1'b0}}) &&
                ((reserved + {2'd0, put_stack}) <= REFILL_MAX);

  lq_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(LQ_DESC_W)
  ) u_spill (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (put_spill || refill),
      .we   (put_spill),
      .addr (put_spill ? wr_ptr_q : rd_ptr_q),
      .wdata(put_desc),
      .rdata(spill_rdata)
  );

  // ==========================================================================
  // Stack update
  // ==========================================================================
  // Pop first, then the refill word, then the returned descriptor.
  reg [LQ_DESC_W-1:0] stack_d[0:STACK-1];
  reg [2:0] depth_d;
  integer i;

  always @* begin
    for (i = 0; i < STACK; i = i + 1) begin
      stack_d[i] = stack_q[i];
    end
    depth_d = depth_q;
    if (take_stack) begin
      depth_d = depth_d - 3'd1;
    end
    if (refill_q) begin
      stack_d[depth_d[1:0]] = spill_rdata;
      depth_d = depth_d + 3'd1;
    end
    if (put_stack) begin
      stack_d[depth_d[1:0]] = put_desc;
      depth_d = depth_d + 3'd1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q   <= {CNT_W{1'b0}};
      depth_q  <= 3'd0;
      refill_q <= 1'b0;
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      spill_q  <= {CNT_W{1'b0}};
      for (i = 0; i < STACK; i = i + 1) begin
        stack_q[i] <= {LQ_DESC_W{1'b0}};
      end
    end else begin
      for (i = 0; i < STACK; i = i + 1) begin
        stack_q[i] <= stack_d[i];
      end
      depth_q  <= depth_d;
      refill_q <= refill;
      if (take_bump) begin
        bump_q <= bump_q + 1'b1;
      end
      if (put_spill) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (refill) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      spill_q <= spill_q + {{(CNT_W - 1) {1'b0}}, put_spill} - {{(CNT_W - 1) {1'b0}}, refill};
    end
  end

  assign free_count = (DEPTH_CNT - bump_q) + {{(CNT_W - 3) {1'b0}}, depth_q} +
                      {{(CNT_W - 1) {1'b0}}, refill_q} + spill_q;

endmodule
