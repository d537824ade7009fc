// ============================================================================
// lq_buf_free.v : free chunk FIFO, done counts and chunk release
// ============================================================================

module lq_buf_free (
    clk,
    rst_n,
    init_done,
    pop_c,
    pop_valid,
    pop_ok,
    pop_chunk,
    rel_c,
    rel_chunk_c,
    rel_copies_c,
    rel_count_c,
    push_room,
    wb_room,
    walk_room,
    push_valid,
    push_chunk,
    free_count
);

  `include "lq_defs.vh"

  // CHUNKS must be a power of two, because the FIFO pointers wrap at it
  parameter integer CHUNKS = LQ_NCHUNK;
  parameter integer COPIES_W = LQ_COPIES_W;

  localparam integer CHUNK_W = $clog2(CHUNKS);
  localparam integer CNT_W = $clog2(CHUNKS + 1);
  localparam integer DONE_W = COPIES_W;

  localparam integer PUSHQ_DEPTH = 8;
  localparam integer PUSHQ_W = 3;
  // Sixteen write-backs, because when every reader takes a multicast chunk
  // the calendar's runs of five read slots leave up to eleven waiting, and
  // a reader refused for room loses its slot.
  localparam integer WBQ_DEPTH = 16;
  localparam integer WBQ_W = 4;
  localparam [CNT_W-1:0] ALL_CHUNKS = CHUNKS[CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  output reg init_done;

  // pop, access stage in, answer one cycle later
  input wire pop_c;
  output reg pop_valid;
  output reg pop_ok;
  output wire [CHUNK_W-1:0] pop_chunk;

  // release, access stage in
  input wire rel_c;
  input wire [CHUNK_W-1:0] rel_chunk_c;
  input wire [COPIES_W-1:0] rel_copies_c;
  input wire [COPIES_W-1:0] rel_count_c;
  output wire push_room;
  output wire wb_room;
  output wire walk_room;

  output reg push_valid;
  output reg [CHUNK_W-1:0] push_chunk;
  output wire [CNT_W-1:0] free_count;

  // ==========================================================================
  // Free chunk FIFO
  // ==========================================================================
  reg [CNT_W-1:0] bump_q;
  reg [CHUNK_W-1:0] rd_ptr_q;
  reg [CHUNK_W-1:0] wr_ptr_q;
  reg [CNT_W-1:0] fifo_count_q;
  reg [CHUNK_W-1:0] pushq_q[0:PUSHQ_DEPTH-1];
  reg [PUSHQ_W:0] pushq_count_q;
  reg [PUSHQ_W-1:0] pushq_head_q;
  reg [PUSHQ_W-1:0] pushq_tail_q;
  reg pop_from_ram_q;
  reg [CHUNK_W-1:0] pop_bump_q;
  reg [CNT_W-1:0] sweep_q;

  // The counter hands out only chunks whose done count the sweep has
  // cleared. Below the sweep the FIFO answers, and a pop that neither can
  // serve is refused as on an empty list.
  wire bump_swept = (bump_q < sweep_q);
  wire pop_bump = pop_c && bump_swept;
  wire pop_ram = pop_c && !bump_swept && (fifo_count_q != {CNT_W{1'b0}});
  wire drain = !pop_c && (pushq_count_q != {(PUSHQ_W + 1) {1'b0}});
  wire [CHUNK_W-1:0] fifo_rdata;

  lq_ram_1p #(
      .DEPTH(CHUNKS),
      .WIDTH(CHUNK_W)
  ) u_fifo_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (pop_ram || drain),
      .we   (drain),
      .addr (drain ? wr_ptr_q : rd_ptr_q),
      .wdata(pushq_q[pushq_head_q]),
      .rdata(fifo_rdata)
  );

  assign pop_chunk = pop_from_ram_q ? fifo_rdata : pop_bump_q;
  assign free_count = (ALL_CHUNKS - bump_q) + fifo_count_q +
      {{(CNT_W - PUSHQ_W - 1) {1'b0}}, pushq_count_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bump_q         <= {CNT_W{1'b0}};
      rd_ptr_q       <= {CHUNK_W{1'b0}};
      wr_ptr_q       <= {CHUNK_W{1'b0}};
      fifo_count_q   <= {CNT_W{1'b0}};
      pop_valid      <= 1'b0;
      pop_ok         <= 1'b0;
      pop_from_ram_q <= 1'b0;
      pop_bump_q     <= {CHUNK_W{1'b0}};
    end else begin
      pop_valid      <= pop_c;
      pop_ok         <= pop_bump || pop_ram;
      pop_from_ram_q <= pop_ram;
      if (pop_bump) begin
        pop_bump_q <= bump_q[CHUNK_W-1:0];
        bump_q     <= bump_q + 1'b1;
      end
      if (pop_ram) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      if (drain) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      fifo_count_q <= fifo_count_q + {{(CNT_W - 1) {1'b0}}, drain} -
          {{(CNT_W - 1) {1'b0}}, pop_ram};
    end
  end

  // ==========================================================================
  // Done counts
  // ==========================================================================
  reg [CHUNK_W-1:0] wbq_chunk_q[0:WBQ_DEPTH-1];
  reg [DONE_W-1:0] wbq_value_q[0:WBQ_DEPTH-1];
  reg [WBQ_W-1:0] wbq_head_q;
  reg [WBQ_W-1:0] wbq_tail_q;
  reg [WBQ_W:0] wbq_count_q;

  // a release of every copy at once frees the chunk without its done count
  wire rel_multi_c = rel_c && (rel_copies_c > rel_count_c);
  wire wb_drain = !rel_multi_c && (wbq_count_q != {(WBQ_W + 1) {1'b0}});

  // Background sweep, in cycles the releases leave idle
  wire sweep = (sweep_q != ALL_CHUNKS) && !rel_multi_c && !wb_drain;
  wire [DONE_W-1:0] done_rdata;

  lq_ram_1p #(
      .DEPTH(CHUNKS),
      .WIDTH(DONE_W)
  ) u_done_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (rel_multi_c || wb_drain || sweep),
      .we   (wb_drain || sweep),
      .addr (sweep ? sweep_q[CHUNK_W-1:0] : (wb_drain ? wbq_chunk_q[wbq_head_q] : rel_chunk_c)),
      .wdata(sweep ? {DONE_W{1'b0}} : wbq_value_q[wbq_head_q]),
      .rdata(done_rdata)
  );

  // release, answer stage
  reg                    rel_d_q;
  reg                    rel_multi_d_q;
  reg     [ CHUNK_W-1:0] rel_chunk_d_q;
  reg     [COPIES_W-1:0] rel_copies_d_q;
  reg     [COPIES_W-1:0] rel_count_d_q;

  // pending write-back of the same chunk, newest wins
  reg                    bypass_hit;
  reg     [  DONE_W-1:0] bypass_value;
  reg     [   WBQ_W-1:0] bypass_slot;
  integer                k;
  always @(*) begin
    bypass_hit   = 1'b0;
    bypass_value = {DONE_W{1'b0}};
    for (k = 0; k < WBQ_DEPTH; k = k + 1) begin
      bypass_slot = wbq_head_q + k[WBQ_W-1:0];
      if ((k[WBQ_W:0] < wbq_count_q) && (wbq_chunk_q[bypass_slot] == rel_chunk_d_q)) begin
        bypass_hit   = 1'b1;
        bypass_value = wbq_value_q[bypass_slot];
      end
    end
  end

  wire [DONE_W-1:0] done_now = bypass_hit ? bypass_value : done_rdata;
  wire [DONE_W-1:0] done_next = done_now + rel_count_d_q;
  wire              last_copy = (done_next == rel_copies_d_q);
  wire              wb_push = rel_d_q && rel_multi_d_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done     <= 1'b0;
      sweep_q       <= {CNT_W{1'b0}};
      rel_d_q       <= 1'b0;
      rel_multi_d_q <= 1'b0;
      wbq_head_q    <= {WBQ_W{1'b0}};
      wbq_tail_q    <= {WBQ_W{1'b0}};
      wbq_count_q   <= {(WBQ_W + 1) {1'b0}};
    end else begin
      init_done <= 1'b1;
      if (sweep) begin
        sweep_q <= sweep_q + 1'b1;
      end
      rel_d_q        <= rel_c;
      rel_multi_d_q  <= rel_multi_c;
      rel_chunk_d_q  <= rel_chunk_c;
      rel_copies_d_q <= rel_copies_c;
      rel_count_d_q  <= rel_count_c;
      if (wb_push) begin
        wbq_chunk_q[wbq_tail_q] <= rel_chunk_d_q;
        wbq_value_q[wbq_tail_q] <= last_copy ? {DONE_W{1'b0}} : done_next;
        wbq_tail_q              <= wbq_tail_q + 1'b1;
      end
      if (wb_drain) begin
        wbq_head_q <= wbq_head_q + 1'b1;
      end
      wbq_count_q <= wbq_count_q + {{WBQ_W{1'b0}}, wb_push} - {{WBQ_W{1'b0}}, wb_drain};
    end
  end

  // ==========================================================================
  // Push queue
  // ==========================================================================
  wire push_now = rel_d_q && (!rel_multi_d_q || last_copy);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushq_head_q  <= {PUSHQ_W{1'b0}};
      pushq_tail_q  <= {PUSHQ_W{1'b0}};
      pushq_count_q <= {(PUSHQ_W + 1) {1'b0}};
      push_valid    <= 1'b0;
      push_chunk    <= {CHUNK_W{1'b0}};
    end else begin
      push_valid <= push_now;
      push_chunk <= rel_chunk_d_q;
      if (push_now) begin
        pushq_q[pushq_tail_q] <= rel_chunk_d_q;
        pushq_tail_q          <= pushq_tail_q + 1'b1;
      end
      if (drain) begin
        pushq_head_q <= pushq_head_q + 1'b1;
      end
      pushq_count_q <= pushq_count_q + {{PUSHQ_W{1'b0}}, push_now} - {{PUSHQ_W{1'b0}}, drain};
    end
  end

  // Two releases can be in flight behind the grant, so room means three places
  assign push_room = (pushq_count_q <= PUSHQ_DEPTH[PUSHQ_W:0] - 4'd3);
  assign wb_room   = (wbq_count_q <= WBQ_DEPTH[WBQ_W:0] - 4'd3);

  // A multi-copy walk holds off while two or more write-backs wait. Its
  // releases would otherwise take every cycle the queue drains in, and
  // reads of multicast frames would lose their slots for want of room.
  assign walk_room = (wbq_count_q <= {{WBQ_W{1'b0}}, 1'b1});

endmodule
