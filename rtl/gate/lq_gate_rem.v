// ============================================================================
// lq_gate_rem.v : shared cycle-start engine, one quotient bit per cycle
// ============================================================================

module lq_gate_rem #(
    parameter integer NREQ = 11
) (
    input  wire               clk,
    input  wire               rst_n,
    input  wire [   NREQ-1:0] req,
    input  wire [NREQ*64-1:0] req_time,
    input  wire [NREQ*64-1:0] req_base,
    input  wire [NREQ*32-1:0] req_cycle,
    output reg  [   NREQ-1:0] gnt,
    output reg  [   NREQ-1:0] done,
    output reg  [       63:0] result
);

  `include "lq_defs.vh"

  localparam integer IDX_W = 4;
  localparam integer SLOTS = 1 << IDX_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_DIFF = 3'd1;
  localparam [2:0] ST_STEP = 3'd2;
  localparam [2:0] ST_FIX = 3'd3;
  localparam [2:0] ST_ADD = 3'd4;

  reg     [         2:0] state_q;
  reg     [   IDX_W-1:0] owner_q;
  reg     [   IDX_W-1:0] rr_q;
  reg     [        63:0] time_q;
  reg     [        63:0] base_q;
  reg     [        31:0] cycle_q;
  reg     [        63:0] dividend_q;
  reg     [        32:0] rem_q;
  reg     [         6:0] count_q;
  reg     [        31:0] add_q;

  // The 4-bit pick and round-robin pointer can name requesters past NREQ, so
  // the request vectors are padded with zeros to keep every read inside them.
  wire    [   SLOTS-1:0] req_slots = {{(SLOTS - NREQ) {1'b0}}, req};
  wire    [SLOTS*64-1:0] time_slots = {{((SLOTS - NREQ) * 64) {1'b0}}, req_time};
  wire    [SLOTS*64-1:0] base_slots = {{((SLOTS - NREQ) * 64) {1'b0}}, req_base};
  wire    [SLOTS*32-1:0] cycle_slots = {{((SLOTS - NREQ) * 32) {1'b0}}, req_cycle};

  // Round-robin pick
  reg                    pick_valid;
  reg     [   IDX_W-1:0] pick;
  integer                k;
  integer                idx;

  always @(*) begin
    pick_valid = 1'b0;
    pick       = {IDX_W{1'b0}};
    for (k = NREQ - 1; k >= 0; k = k - 1) begin
      idx = {28'd0, rr_q} + k + 1;
      if (idx >= NREQ) begin
        idx = idx - NREQ;
      end
      if (req_slots[idx[IDX_W-1:0]]) begin
        pick_valid = 1'b1;
        pick       = idx[IDX_W-1:0];
      end
    end
  end

  // Time less base, and time plus the cycle remainder, each with both upper
  // halves formed and the lower carry choosing one. The increment is kept, so
  // that synthesis does not fold it into a carry chain behind the lower sum.
  wire [32:0] diff_low = {1'b0, time_q[31:0]} - {1'b0, base_q[31:0]};
  wire [31:0] diff_high = time_q[63:32] - base_q[63:32];
  wire [31:0] diff_high_borrow = time_q[63:32] + ~base_q[63:32];
  wire [63:0] diff = {diff_low[32] ? diff_high_borrow : diff_high, diff_low[31:0]};
  wire [32:0] sum_low = {1'b0, time_q[31:0]} + {1'b0, add_q};
  (* keep *) wire [31:0] sum_high_up = time_q[63:32] + 32'd1;
  wire [63:0] sum = {sum_low[32] ? sum_high_up : time_q[63:32], sum_low[31:0]};

  // Restoring remainder step
  wire [32:0] rem_shift = {rem_q[31:0], dividend_q[63]};
  wire [33:0] rem_diff = {1'b0, rem_shift} - {2'b00, cycle_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q    <= ST_IDLE;
      owner_q    <= {IDX_W{1'b0}};
      rr_q       <= {IDX_W{1'b0}};
      time_q     <= 64'd0;
      base_q     <= 64'd0;
      cycle_q    <= 32'd0;
      dividend_q <= 64'd0;
      rem_q      <= 33'd0;
      count_q    <= 7'd0;
      add_q      <= 32'd0;
      gnt        <= {NREQ{1'b0}};
      done       <= {NREQ{1'b0}};
      result     <= 64'd0;
    end else begin
      gnt  <= {NREQ{1'b0}};
      done <= {NREQ{1'b0}};
      case (state_q)
        ST_IDLE: begin
          if (pick_valid) begin
            owner_q   <= pick;
            rr_q      <= pick;
            time_q    <= time_slots[pick*64+:64];
            base_q    <= base_slots[pick*64+:64];
            cycle_q   <= cycle_slots[pick*32+:32];
            gnt[pick] <= 1'b1;
            state_q   <= ST_DIFF;
          end
        end

        ST_DIFF: begin
          dividend_q <= diff;
          rem_q      <= 33'd0;
          count_q    <= 7'd0;
          state_q    <= ST_STEP;
        end

        ST_STEP: begin
          // A base at or after the time is itself the first cycle start
          if (count_q == 7'd0 && (dividend_q[63] || dividend_q == 64'd0)) begin
            result        <= base_q;
            done[owner_q] <= 1'b1;
            state_q       <= ST_IDLE;
          end else begin
            rem_q      <= rem_diff[33] ? rem_shift : rem_diff[32:0];
            dividend_q <= {dividend_q[62:0], 1'b0};
            count_q    <= count_q + 7'd1;
            if (count_q == 7'd63) begin
              state_q <= ST_FIX;
            end
          end
        end

        ST_FIX: begin
          add_q   <= (rem_q == 33'd0) ? 32'd0 : (cycle_q - rem_q[31:0]);
          state_q <= ST_ADD;
        end

        ST_ADD: begin
          result        <= sum;
          done[owner_q] <= 1'b1;
          state_q       <= ST_IDLE;
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

endmodule
