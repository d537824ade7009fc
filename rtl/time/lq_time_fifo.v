// ============================================================================
// lq_time_fifo.v : small shift-register FIFO for time records
// ============================================================================

// A push into a full FIFO is dropped. A pop and a push in the same cycle are
// both taken. A clear empties the FIFO and takes no push or pop.

module lq_time_fifo #(
    parameter integer DEPTH = 8,
    parameter integer WIDTH = 64,
    parameter integer CNT_W = 4
) (
    input wire clk,
    input wire rst_n,

    input wire             clear,
    input wire             push,
    input wire [WIDTH-1:0] push_data,
    input wire             pop,

    output wire             head_valid,
    output wire [WIDTH-1:0] head_data,
    output wire             pushed,
    output wire             full,
    output wire [CNT_W-1:0] count
);

  reg     [DEPTH*WIDTH-1:0] entry_q;
  reg     [      CNT_W-1:0] count_q;

  wire                      empty = (count_q == {CNT_W{1'b0}});
  wire                      is_full = (count_q == DEPTH[CNT_W-1:0]);
  wire                      do_pop = pop & ~empty & ~clear;
  wire                      do_push = push & (~is_full | do_pop) & ~clear;
  wire    [      CNT_W-1:0] write_index = do_pop ? count_q - {{(CNT_W - 1) {1'b0}}, 1'b1} : count_q;

  integer                   i;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_q <= {(DEPTH * WIDTH) {1'b0}};
      count_q <= {CNT_W{1'b0}};
    end else begin
      if (do_pop) begin
        for (i = 0; i < DEPTH - 1; i = i + 1) begin
          entry_q[i*WIDTH+:WIDTH] <= entry_q[(i+1)*WIDTH+:WIDTH];
        end
      end
      if (do_push) begin
        for (i = 0; i < DEPTH; i = i + 1) begin
          if (write_index == i[CNT_W-1:0]) begin
            entry_q[i*WIDTH+:WIDTH] <= push_data;
          end
        end
      end
      if (clear) begin
        count_q <= {CNT_W{1'b0}};
      end else begin
        count_q <= count_q + {{(CNT_W - 1) {1'b0}}, do_push} - {{(CNT_W - 1) {1'b0}}, do_pop};
      end
    end
  end

  assign head_valid = ~empty;
  assign head_data  = entry_q[0+:WIDTH];
  assign pushed     = do_push;
  assign full       = is_full;
  assign count      = count_q;

endmodule
