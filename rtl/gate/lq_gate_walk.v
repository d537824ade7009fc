// ============================================================================
// lq_gate_walk.v : gate list look-ahead walker and segment stages
// ============================================================================

module lq_gate_walk #(
    parameter integer PIECE_NS = 512
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [63:0] now,
    input  wire [63:0] now_horizon,
    input  wire        time_step,
    // change and restart
    input  wire [ 7:0] pend_len,
    input  wire [63:0] pend_base,
    input  wire [31:0] pend_cycle,
    input  wire [31:0] pend_ext,
    input  wire        pend_swap,
    input  wire        ext_ok,
    input  wire        change_ready,
    input  wire [63:0] change_start,
    input  wire        restart_ready,
    input  wire [63:0] restart_time,
    input  wire        freeze,
    input  wire        cut,
    input  wire [63:0] cut_offset,
    output wire        installed,
    output wire        restart_taken,
    output wire        walker_on,
    output wire        drained,
    output wire        adjustable,
    output wire [63:0] cycle_start,
    output wire [63:0] boundary,
    output wire        walk_ok,
    output wire [63:0] walk_pos,
    output wire        underrun,
    output wire        running,
    output wire [ 7:0] oper_len,
    output wire [63:0] oper_base,
    output wire [31:0] oper_cycle,
    output wire        oper_sel,
    // list bank access
    input  wire        list_go,
    input  wire        list_bank,
    input  wire        list_we,
    input  wire [ 6:0] list_addr,
    input  wire [39:0] list_wdata,
    input  wire        list_rd_bank,
    output wire [39:0] list_rdata,
    // segments to the window builder
    output wire        seg_valid,
    output wire [63:0] seg_start,
    output wire [63:0] seg_end,
    output wire [ 7:0] seg_mask,
    output wire        seg_brk,
    input  wire        seg_take
);

  `include "lq_defs.vh"

  localparam [31:0] PIECE = PIECE_NS[31:0];

  localparam [2:0] C_IDLE = 3'd0;
  localparam [2:0] C_WAIT = 3'd1;
  localparam [2:0] C_RUN = 3'd2;
  localparam [2:0] C_BND1 = 3'd3;
  localparam [2:0] C_BND2 = 3'd4;
  localparam [2:0] C_BND3 = 3'd5;
  localparam [2:0] C_EXT = 3'd6;

  // Wrap-safe order of two schedule times
  function automatic walk_before;
    input [63:0] a;
    input [63:0] b;
    begin
      walk_before = $signed(a - b) < 64'sd0;
    end
  endfunction

  // Time plus a 32-bit offset, the upper half chosen by the lower carry
  function automatic [63:0] time_add;
    input [63:0] a;
    input [31:0] b;
    reg [32:0] low;
    begin
      low      = {1'b0, a[31:0]} + {1'b0, b};
      time_add = {low[32] ? a[63:32] + 32'd1 : a[63:32], low[31:0]};
    end
  endfunction

  // Difference of two times, both upper halves formed and the lower borrow
  // choosing one, so no carry ripples through all 64 bits
  function automatic [63:0] time_sub;
    input [63:0] a;
    input [63:0] b;
    reg [32:0] low;
    reg [31:0] high;
    reg [31:0] high_borrow;
    begin
      low         = {1'b0, a[31:0]} - {1'b0, b[31:0]};
      high        = a[63:32] - b[63:32];
      high_borrow = a[63:32] + ~b[63:32];
      time_sub    = {low[32] ? high_borrow : high, low[31:0]};
    end
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  // operational list
  reg [7:0] oper_len_q;
  reg [63:0] oper_base_q;
  reg [31:0] oper_cycle_q;
  reg [31:0] oper_ext_q;
  reg oper_sel_q;
  reg [2:0] gen_q;
  reg running_q;

  // walker core
  reg [2:0] c_state_q;
  reg [63:0] st_cyc_q;
  reg [31:0] st_off_q;
  reg [31:0] st_len_q;
  reg [31:0] room_q;
  reg [31:0] pos_q;
  reg [31:0] piece_end_q;
  reg [32:0] piece_lim_q;
  reg [31:0] split_q;
  reg [63:0] st_b_q;
  reg [63:0] st_dlt_q;
  reg [7:0] last_mask_q;
  reg have_prev_q;
  reg brk_next_q;

  // absolute time stage and builder input
  reg d_valid_q;
  reg [63:0] d_cyc_q;
  reg [31:0] d_soff_q;
  reg [31:0] d_eoff_q;
  reg [7:0] d_mask_q;
  reg d_brk_q;
  reg e_valid_q;
  reg [63:0] e_start_q;
  reg [63:0] e_end_q;
  reg [7:0] e_mask_q;
  reg e_brk_q;
  reg [63:0] walk_pos_q;
  reg walk_ok_q;
  reg ahead_q;
  reg behind_q;

  // ==========================================================================
  // Entry reads
  // ==========================================================================
  wire fb_any;
  wire [2:0] fb_gen;
  wire fb_last;
  wire [7:0] fb_mask;
  wire [31:0] fb_ivl;
  wire fb_pop;

  assign walker_on = (c_state_q != C_IDLE) && (c_state_q != C_WAIT);

  lq_gate_fetch u_fetch (
      .clk         (clk),
      .rst_n       (rst_n),
      .run         (walker_on),
      .oper_sel    (oper_sel_q),
      .oper_len    (oper_len_q),
      .gen         (gen_q),
      .head_valid  (fb_any),
      .head_gen    (fb_gen),
      .head_last   (fb_last),
      .head_mask   (fb_mask),
      .head_ivl    (fb_ivl),
      .pop         (fb_pop),
      .list_go     (list_go),
      .list_bank   (list_bank),
      .list_we     (list_we),
      .list_addr   (list_addr),
      .list_wdata  (list_wdata),
      .list_rd_bank(list_rd_bank),
      .list_rdata  (list_rdata)
  );

  // ==========================================================================
  // Walker core decode
  // ==========================================================================
  wire e_free = !e_valid_q || seg_take;
  wire d_ready = !d_valid_q || e_free;

  wire fb_drop = fb_any && (fb_gen != gen_q);
  wire c_proc = (c_state_q == C_RUN) && fb_any && !fb_drop && !freeze && !ahead_q && d_ready;

  // The room left in the cycle (st_len_q - st_off_q) is kept in its own
  // register, so the entry's interval meets one compare before the cut.
  wire [31:0] end_raw = st_off_q + fb_ivl;
  wire [31:0] room_left = room_q - fb_ivl;
  wire end_cut = (fb_ivl >= room_q);
  // A cut never ends the cycle before the pieces already emitted. Inside a
  // cycle split_q equals pos_q - st_off_q, so it is the room of a cut at
  // pos_q. Both subtractions are kept, so that synthesis does not merge them
  // into one behind the compares that choose the cut.
  wire cut_at_pos = (cut_offset[31:0] < pos_q);
  wire [31:0] cut_len = cut_at_pos ? pos_q : cut_offset[31:0];
  (* keep *) wire [31:0] cut_room_raw = cut_offset[31:0] - st_off_q;
  (* keep *) wire [31:0] oper_room = oper_cycle_q - st_off_q;
  wire [31:0] cut_room = cut_at_pos ? split_q : cut_room_raw;
  wire cycle_fin = fb_last || end_cut;
  wire [31:0] seg_stop = cycle_fin ? st_len_q : end_raw;
  wire seg_emit = cycle_fin ? (st_len_q != pos_q) : (fb_ivl != split_q);

  // A segment longer than PIECE is emitted in pieces of PIECE, so the scanned
  // range never runs more than three pieces past the horizon and a change
  // request can be placed beyond it at a fixed lead. Both compares are
  // against the piece limit from the entry start and run in parallel. The
  // limit has a carry bit, so a cycle ending near 2^32 ns never wraps it.
  // The piece ends at the lesser of room and interval, or at the room for the
  // last entry, so the cut waits for neither end_cut nor a select.
  wire piece_room = {1'b0, room_q} > piece_lim_q;
  wire piece_ivl = {1'b0, fb_ivl} > piece_lim_q;
  wire piece_cut = piece_room && (fb_last || piece_ivl);

  // Cycle end, the upper half chosen by the lower carry. The increment is
  // kept, so that synthesis does not fold it into a carry chain behind the
  // lower sum.
  wire [32:0] bnd_low = {1'b0, st_cyc_q[31:0]} + {1'b0, st_len_q};
  (* keep *) wire [31:0] bnd_high_up = st_cyc_q[63:32] + 32'd1;
  wire [63:0] bnd = {bnd_low[32] ? bnd_high_up : st_cyc_q[63:32], bnd_low[31:0]};

  wire dlt_le0 = st_dlt_q[63] || (st_dlt_q == 64'd0);
  wire dlt_lt_cycle = (st_dlt_q[63:32] == 32'd0) && (st_dlt_q[31:0] < oper_cycle_q);
  wire dlt_lt_ext = (st_dlt_q[63:32] == 32'd0) && (st_dlt_q[31:0] < oper_ext_q);

  assign fb_pop = fb_drop || (c_proc && !piece_cut);

  wire before_horizon = walk_before(walk_pos_q, now_horizon);
  wire walk_behind = walk_ok_q && walker_on && walk_before(walk_pos_q, now);

  assign installed = ((c_state_q == C_IDLE) && change_ready) || ((c_state_q == C_BND3) && dlt_le0);
  assign restart_taken = (c_state_q == C_WAIT) && restart_ready;
  assign drained = !d_valid_q &&
      ((c_state_q == C_RUN) || (c_state_q == C_BND2) || (c_state_q == C_EXT) || !walker_on);
  assign adjustable = (c_state_q == C_RUN) || (c_state_q == C_EXT);
  assign cycle_start = st_cyc_q;
  assign boundary = st_b_q;
  assign walk_ok = walk_ok_q;
  assign walk_pos = walk_pos_q;
  assign underrun = walk_behind && !behind_q;
  assign running = running_q;
  assign oper_len = oper_len_q;
  assign oper_base = oper_base_q;
  assign oper_cycle = oper_cycle_q;
  assign oper_sel = oper_sel_q;

  // ==========================================================================
  // Walker
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oper_len_q   <= 8'd0;
      oper_base_q  <= 64'd0;
      oper_cycle_q <= 32'd0;
      oper_ext_q   <= 32'd0;
      oper_sel_q   <= 1'b0;
      gen_q        <= 3'd0;
      running_q    <= 1'b0;
      c_state_q    <= C_IDLE;
      st_cyc_q     <= 64'd0;
      st_off_q     <= 32'd0;
      st_len_q     <= 32'd0;
      room_q       <= 32'd0;
      pos_q        <= 32'd0;
      piece_end_q  <= PIECE;
      piece_lim_q  <= {1'b0, PIECE};
      split_q      <= 32'd0;
      st_b_q       <= 64'd0;
      st_dlt_q     <= 64'd0;
      last_mask_q  <= 8'd0;
      have_prev_q  <= 1'b0;
      brk_next_q   <= 1'b0;
      d_valid_q    <= 1'b0;
      d_cyc_q      <= 64'd0;
      d_soff_q     <= 32'd0;
      d_eoff_q     <= 32'd0;
      d_mask_q     <= 8'd0;
      d_brk_q      <= 1'b0;
      e_valid_q    <= 1'b0;
      e_start_q    <= 64'd0;
      e_end_q      <= 64'd0;
      e_mask_q     <= 8'd0;
      e_brk_q      <= 1'b0;
      walk_pos_q   <= 64'd0;
      walk_ok_q    <= 1'b0;
      ahead_q      <= 1'b0;
      behind_q     <= 1'b0;
    end else begin
      // ----------------------------------------------------------------------
      // Absolute time stage
      // ----------------------------------------------------------------------
      if (e_free) begin
        e_valid_q <= d_valid_q;
        if (d_valid_q) begin
          e_start_q  <= time_add(d_cyc_q, d_soff_q);
          e_end_q    <= time_add(d_cyc_q, d_eoff_q);
          e_mask_q   <= d_mask_q;
          e_brk_q    <= d_brk_q;
          walk_pos_q <= time_add(d_cyc_q, d_eoff_q);
          walk_ok_q  <= 1'b1;
        end
      end
      if (d_ready) begin
        d_valid_q <= 1'b0;
      end

      // Scan horizon and underrun
      ahead_q  <= walk_ok_q && !before_horizon;
      behind_q <= walk_behind;

      // ----------------------------------------------------------------------
      // Walker core
      // ----------------------------------------------------------------------
      case (c_state_q)
        C_IDLE: begin
          if (change_ready) begin
            oper_len_q   <= pend_len;
            oper_base_q  <= pend_base;
            oper_cycle_q <= pend_cycle;
            oper_ext_q   <= pend_ext;
            oper_sel_q   <= oper_sel_q ^ pend_swap;
            gen_q        <= gen_q + 3'd1;
            st_cyc_q     <= change_start;
            st_off_q     <= 32'd0;
            st_len_q     <= pend_cycle;
            room_q       <= pend_cycle;
            pos_q        <= 32'd0;
            piece_end_q  <= PIECE;
            piece_lim_q  <= {1'b0, PIECE};
            split_q      <= 32'd0;
            have_prev_q  <= 1'b0;
            brk_next_q   <= 1'b1;
            running_q    <= 1'b1;
            c_state_q    <= C_RUN;
          end
        end

        C_WAIT: begin
          if (restart_ready) begin
            st_cyc_q    <= restart_time;
            st_len_q    <= 32'd0;
            st_off_q    <= 32'd0;
            room_q      <= 32'd0;
            pos_q       <= 32'd0;
            piece_end_q <= PIECE;
            piece_lim_q <= {1'b0, PIECE};
            split_q     <= 32'd0;
            have_prev_q <= 1'b0;
            brk_next_q  <= 1'b1;
            c_state_q   <= C_BND1;
          end
        end

        C_RUN: begin
          // The segment fields load whenever the stage is free and only the
          // valid bit waits for the emit decision, to keep it off their enables.
          if (d_ready) begin
            d_cyc_q  <= st_cyc_q;
            d_soff_q <= pos_q;
            d_eoff_q <= piece_cut ? piece_end_q : seg_stop;
            d_mask_q <= fb_mask;
            d_brk_q  <= brk_next_q;
          end
          if (c_proc && piece_cut) begin
            pos_q       <= piece_end_q;
            piece_end_q <= piece_end_q + PIECE;
            piece_lim_q <= piece_lim_q + {1'b0, PIECE};
            split_q     <= split_q + PIECE;
            d_valid_q   <= 1'b1;
            brk_next_q  <= 1'b0;
            last_mask_q <= fb_mask;
          end
          if (c_proc && !piece_cut) begin
            st_off_q    <= seg_stop;
            room_q      <= cycle_fin ? 32'd0 : room_left;
            pos_q       <= seg_stop;
            piece_end_q <= seg_stop + PIECE;
            piece_lim_q <= {1'b0, PIECE};
            split_q     <= 32'd0;
            if (seg_emit) begin
              d_valid_q   <= 1'b1;
              brk_next_q  <= 1'b0;
              last_mask_q <= fb_mask;
            end
            if (cycle_fin) begin
              gen_q       <= gen_q + 3'd1;
              have_prev_q <= 1'b1;
              c_state_q   <= C_BND1;
            end
          end
        end

        C_BND1: begin
          st_b_q    <= bnd;
          c_state_q <= C_BND2;
        end

        C_BND2: begin
          if (!freeze) begin
            if (change_ready) begin
              st_dlt_q  <= time_sub(change_start, st_b_q);
              c_state_q <= C_BND3;
            end else begin
              st_cyc_q    <= st_b_q;
              st_off_q    <= 32'd0;
              st_len_q    <= oper_cycle_q;
              room_q      <= oper_cycle_q;
              pos_q       <= 32'd0;
              piece_end_q <= PIECE;
              piece_lim_q <= {1'b0, PIECE};
              split_q     <= 32'd0;
              c_state_q   <= C_RUN;
            end
          end
        end

        C_BND3: begin
          if (dlt_le0) begin
            oper_len_q   <= pend_len;
            oper_base_q  <= pend_base;
            oper_cycle_q <= pend_cycle;
            oper_ext_q   <= pend_ext;
            oper_sel_q   <= oper_sel_q ^ pend_swap;
            gen_q        <= gen_q + 3'd1;
            st_cyc_q     <= change_start;
            st_off_q     <= 32'd0;
            st_len_q     <= pend_cycle;
            room_q       <= pend_cycle;
            pos_q        <= 32'd0;
            piece_end_q  <= PIECE;
            piece_lim_q  <= {1'b0, PIECE};
            split_q      <= 32'd0;
            have_prev_q  <= 1'b0;
            brk_next_q   <= 1'b1;
            c_state_q    <= C_RUN;
          end else begin
            st_cyc_q    <= st_b_q;
            st_off_q    <= 32'd0;
            pos_q       <= 32'd0;
            piece_end_q <= PIECE;
            piece_lim_q <= {1'b0, PIECE};
            split_q     <= 32'd0;
            if (dlt_lt_cycle) begin
              st_len_q <= st_dlt_q[31:0];
              room_q   <= st_dlt_q[31:0];
            end else begin
              st_len_q <= oper_cycle_q;
              room_q   <= oper_cycle_q;
            end
            if (dlt_lt_cycle && have_prev_q && dlt_lt_ext && ext_ok) begin
              c_state_q <= C_EXT;
            end else begin
              c_state_q <= C_RUN;
            end
          end
        end

        C_EXT: begin
          // Last old cycle ends within the extension, so its final state holds
          // from the boundary to the change, emitted in pieces like any segment.
          // A cut at the pieces already emitted leaves nothing to emit.
          if (st_len_q == pos_q && !freeze) begin
            st_off_q  <= st_len_q;
            room_q    <= 32'd0;
            c_state_q <= C_BND1;
          end else if (d_ready && !freeze && !ahead_q) begin
            d_valid_q <= 1'b1;
            d_cyc_q   <= st_cyc_q;
            d_soff_q  <= pos_q;
            d_mask_q  <= last_mask_q;
            d_brk_q   <= 1'b0;
            if (piece_room) begin
              d_eoff_q    <= piece_end_q;
              pos_q       <= piece_end_q;
              piece_end_q <= piece_end_q + PIECE;
              piece_lim_q <= piece_lim_q + {1'b0, PIECE};
              split_q     <= split_q + PIECE;
            end else begin
              d_eoff_q  <= st_len_q;
              st_off_q  <= st_len_q;
              pos_q     <= st_len_q;
              room_q    <= 32'd0;
              c_state_q <= C_BND1;
            end
          end
        end

        default: c_state_q <= C_IDLE;
      endcase

      // ----------------------------------------------------------------------

      // ----------------------------------------------------------------------
      // Cut of the current cycle
      // ----------------------------------------------------------------------
      // Cut the walker's current cycle at a change that lands inside it.
      // A cycle cut for a request that this one replaced gets its full
      // length back when the new change lies beyond it. An extension in
      // progress is only shortened.
      if (cut && adjustable) begin
        if (c_state_q == C_EXT) begin
          if (cut_offset[63:32] == 32'd0 && cut_offset[31:0] < st_len_q) begin
            st_len_q <= cut_len;
            room_q   <= cut_room;
          end
        end else if (cut_offset[63:32] == 32'd0 && cut_offset[31:0] < oper_cycle_q) begin
          st_len_q <= cut_len;
          room_q   <= cut_room;
        end else begin
          st_len_q <= oper_cycle_q;
          room_q   <= oper_room;
        end
      end

      // ----------------------------------------------------------------------
      // Time step
      // ----------------------------------------------------------------------
      if (time_step) begin
        gen_q     <= gen_q + 3'd1;
        d_valid_q <= 1'b0;
        e_valid_q <= 1'b0;
        walk_ok_q <= 1'b0;
        ahead_q   <= 1'b0;
        behind_q  <= 1'b0;
        if (running_q) begin
          c_state_q <= C_WAIT;
        end
      end
    end
  end

  // ==========================================================================
  // Segments
  // ==========================================================================
  assign seg_valid = e_valid_q && !time_step;
  assign seg_start = e_start_q;
  assign seg_end   = e_end_q;
  assign seg_mask  = e_mask_q;
  assign seg_brk   = e_brk_q;

endmodule
