// ============================================================================
// lq_gate_win.v : per-class current and next open window
// ============================================================================

module lq_gate_win #(
    // Proofs build only the lowest classes, the rest never open
    parameter integer CLASSES = 8
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         clear,
    input  wire [ 63:0] now,
    input  wire         seg_valid,
    input  wire [ 63:0] seg_start,
    input  wire [ 63:0] seg_end,
    input  wire [  7:0] seg_mask,
    input  wire         seg_brk,
    output wire         seg_take,
    output wire [  7:0] cur_valid,
    output wire [511:0] cur_open,
    output wire [511:0] cur_close,
    output wire [  7:0] nxt_valid,
    output wire [511:0] nxt_open,
    output wire [511:0] nxt_close,
    output wire [  7:0] cur_state
);

  `include "lq_defs.vh"

  localparam [1:0] GROW_NONE = 2'd0;
  localparam [1:0] GROW_CUR = 2'd1;
  localparam [1:0] GROW_NXT = 2'd2;

  // Wrap-safe order of two schedule times
  function automatic win_before;
    input [63:0] a;
    input [63:0] b;
    begin
      win_before = $signed(a - b) < 64'sd0;
    end
  endfunction

  wire [7:0] need_new;
  wire [7:0] full;

  assign seg_take = seg_valid && ((need_new & full) == 8'd0);

  genvar c;
  generate
    for (c = 0; c < CLASSES; c = c + 1) begin : g_class
      reg         cur_v_q;
      reg  [63:0] cur_o_q;
      reg  [63:0] cur_c_q;
      reg         nxt_v_q;
      reg  [63:0] nxt_o_q;
      reg  [63:0] nxt_c_q;
      reg  [ 1:0] grow_q;
      reg         exp_q;
      reg         cur_wr_q;
      reg         state_q;

      wire        before_close = win_before(now, cur_c_q);
      wire        before_open = win_before(now, cur_o_q);
      wire        before_next_close = win_before(now, nxt_c_q);
      wire        before_next_open = win_before(now, nxt_o_q);
      wire        promote = cur_v_q && exp_q && !cur_wr_q;

      assign need_new[c] = seg_valid && seg_mask[c] && (seg_brk || grow_q == GROW_NONE);
      assign full[c]     = cur_v_q && nxt_v_q;

      // Next state
      reg        cur_v_d;
      reg [63:0] cur_o_d;
      reg [63:0] cur_c_d;
      reg        nxt_v_d;
      reg [63:0] nxt_o_d;
      reg [63:0] nxt_c_d;
      reg [ 1:0] grow_d;

      always @(*) begin
        cur_v_d = cur_v_q;
        cur_o_d = cur_o_q;
        cur_c_d = cur_c_q;
        nxt_v_d = nxt_v_q;
        nxt_o_d = nxt_o_q;
        nxt_c_d = nxt_c_q;
        grow_d  = grow_q;

        // expiry
        if (promote) begin
          cur_v_d = nxt_v_q;
          cur_o_d = nxt_o_q;
          cur_c_d = nxt_c_q;
          nxt_v_d = 1'b0;
          if (grow_q == GROW_NXT) begin
            grow_d = GROW_CUR;
          end else begin
            grow_d = GROW_NONE;
          end
        end

        // scanned segment
        if (seg_take) begin
          if (seg_brk) begin
            grow_d = GROW_NONE;
          end
          if (!seg_mask[c]) begin
            grow_d = GROW_NONE;
          end else if (grow_d == GROW_CUR) begin
            cur_c_d = seg_end;
          end else if (grow_d == GROW_NXT) begin
            nxt_c_d = seg_end;
          end else if (!cur_v_d) begin
            cur_v_d = 1'b1;
            cur_o_d = seg_start;
            cur_c_d = seg_end;
            grow_d  = GROW_CUR;
          end else begin
            nxt_v_d = 1'b1;
            nxt_o_d = seg_start;
            nxt_c_d = seg_end;
            grow_d  = GROW_NXT;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cur_v_q  <= 1'b0;
          cur_o_q  <= 64'd0;
          cur_c_q  <= 64'd0;
          nxt_v_q  <= 1'b0;
          nxt_o_q  <= 64'd0;
          nxt_c_q  <= 64'd0;
          grow_q   <= GROW_NONE;
          exp_q    <= 1'b0;
          cur_wr_q <= 1'b0;
          state_q  <= 1'b0;
        end else if (clear) begin
          cur_v_q  <= 1'b0;
          nxt_v_q  <= 1'b0;
          grow_q   <= GROW_NONE;
          exp_q    <= 1'b0;
          cur_wr_q <= 1'b1;
          state_q  <= 1'b0;
        end else begin
          cur_v_q <= cur_v_d;
          cur_o_q <= cur_o_d;
          cur_c_q <= cur_c_d;
          nxt_v_q <= nxt_v_d;
          nxt_o_q <= nxt_o_d;
          nxt_c_q <= nxt_c_d;
          grow_q <= grow_d;
          // Expiry is a registered compare, so it is ignored for one cycle
          // after the current window is written
          exp_q <= !before_close;
          cur_wr_q <= (cur_v_d != cur_v_q) || (cur_o_d != cur_o_q) || (cur_c_d != cur_c_q);
          // The next window counts as well, so that a class open on both
          // sides of a switchover shows no gap while the current one retires
          state_q  <= (cur_v_q && !before_open && before_close) ||
                      (nxt_v_q && !before_next_open && before_next_close);
        end
      end

      assign cur_valid[c]        = cur_v_q;
      assign cur_open[c*64+:64]  = cur_o_q;
      assign cur_close[c*64+:64] = cur_c_q;
      assign cur_state[c]        = state_q;
      assign nxt_valid[c]        = nxt_v_q;
      assign nxt_open[c*64+:64]  = nxt_o_q;
      assign nxt_close[c*64+:64] = nxt_c_q;
    end

    for (c = CLASSES; c < LQ_NCLASS; c = c + 1) begin : g_no_class
      assign need_new[c]         = 1'b0;
      assign full[c]             = 1'b0;
      assign cur_valid[c]        = 1'b0;
      assign cur_open[c*64+:64]  = 64'd0;
      assign cur_close[c*64+:64] = 64'd0;
      assign cur_state[c]        = 1'b0;
      assign nxt_valid[c]        = 1'b0;
      assign nxt_open[c*64+:64]  = 64'd0;
      assign nxt_close[c*64+:64] = 64'd0;
    end
  endgenerate

endmodule
