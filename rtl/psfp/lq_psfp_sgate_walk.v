// ============================================================================
// lq_psfp_sgate_walk.v : stream gate sweep over the segment rows
// ============================================================================

module lq_psfp_sgate_walk (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_sched,
    input  wire         kill,
    input  wire [127:0] row_valid,
    input  wire [127:0] armed,
    input  wire [127:0] restart_ready,
    output reg          evt_valid,
    output reg  [  6:0] evt_gate,
    output reg          evt_rebuilt,
    output reg          evt_installed,
    output reg          evt_switch,
    output reg          evt_started,
    output reg  [142:0] evt_eval_row,
    output wire         pool_rd,
    output wire [  9:0] pool_addr,
    input  wire [ 36:0] pool_rdata,
    input  wire         eng_rd_req,
    input  wire [  6:0] eng_rd_gate,
    output wire         eng_rd_ack,
    output wire [398:0] eng_rd_row,
    input  wire         eng_wr_req,
    input  wire [  6:0] eng_wr_gate,
    input  wire [212:0] eng_wr_row,
    output wire         eng_wr_ack
);

  `include "lq_defs.vh"
  `include "lq_psfp_sgate.vh"

  // Difference of two 64-bit times in four 16-bit pieces, each formed for
  // both borrows and chosen by the piece below, because both operands come
  // straight from the RAMs.
  function automatic [63:0] sub64_pieces;
    input [63:0] a;
    input [63:0] b;
    reg [16:0] piece0;
    reg [16:0] piece1;
    reg [16:0] piece1_borrow;
    reg [16:0] piece2;
    reg [16:0] piece2_borrow;
    reg [15:0] piece3;
    reg [15:0] piece3_borrow;
    reg        borrow1;
    reg        borrow2;
    reg        borrow3;
    begin
      piece0 = {1'b0, a[15:0]} - {1'b0, b[15:0]};
      piece1 = {1'b0, a[31:16]} - {1'b0, b[31:16]};
      piece1_borrow = {1'b0, a[31:16]} - {1'b0, b[31:16]} - 17'd1;
      piece2 = {1'b0, a[47:32]} - {1'b0, b[47:32]};
      piece2_borrow = {1'b0, a[47:32]} - {1'b0, b[47:32]} - 17'd1;
      piece3 = a[63:48] - b[63:48];
      piece3_borrow = a[63:48] - b[63:48] - 16'd1;
      borrow1 = piece0[16];
      borrow2 = borrow1 ? piece1_borrow[16] : piece1[16];
      borrow3 = borrow2 ? piece2_borrow[16] : piece2[16];
      sub64_pieces = {
        borrow3 ? piece3_borrow : piece3,
        borrow2 ? piece2_borrow[15:0] : piece2[15:0],
        borrow1 ? piece1_borrow[15:0] : piece1[15:0],
        piece0[15:0]
      };
    end
  endfunction

  // ==========================================================================
  // Slot parity
  // ==========================================================================
  // A visit reads its rows in an even cycle and writes back five cycles later,
  // in an odd one, so the walk RAM never sees a read and a write together.
  reg even_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      even_q <= 1'b1;
    end else begin
      even_q <= !even_q;
    end
  end

  reg [LQ_SGATE_W-1:0] gate_q;
  wire steal = even_q && eng_rd_req;
  wire issue = even_q && !eng_rd_req && !kill;

  assign eng_rd_ack = steal;
  assign eng_wr_ack = !even_q && eng_wr_req;

  // ==========================================================================
  // Walk and next rows
  // ==========================================================================
  reg                   v5_valid_q;
  reg                   v5_write_q;
  reg  [LQ_SGATE_W-1:0] v5_gate_q;
  reg  [  LQ_SGW_W-1:0] v5_row_q;

  wire                  walk_write = !even_q && v5_valid_q && v5_write_q && !kill;
  wire [  LQ_SGW_W-1:0] walk_rdata;
  wire [  LQ_SGN_W-1:0] next_rdata;

  lq_ram_1p #(
      .DEPTH(LQ_NSGATE),
      .WIDTH(LQ_SGW_W)
  ) u_walk_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (even_q || walk_write),
      .we   (walk_write),
      .addr (even_q ? (steal ? eng_rd_gate : gate_q) : v5_gate_q),
      .wdata(v5_row_q),
      .rdata(walk_rdata)
  );

  lq_ram_1p #(
      .DEPTH(LQ_NSGATE),
      .WIDTH(LQ_SGN_W)
  ) u_next_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (issue || eng_wr_ack),
      .we   (eng_wr_ack),
      .addr (even_q ? gate_q : eng_wr_gate),
      .wdata(eng_wr_row),
      .rdata(next_rdata)
  );

  assign eng_rd_row = walk_rdata;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gate_q <= {LQ_SGATE_W{1'b0}};
    end else if (issue) begin
      gate_q <= gate_q + 1'b1;
    end
  end

  // ==========================================================================
  // V1: rows read, compare with now and with the change time
  // ==========================================================================
  reg                  v1_valid_q;
  reg [LQ_SGATE_W-1:0] v1_gate_q;
  reg                  v1_row_valid_q;
  reg                  v1_armed_q;
  reg                  v1_restart_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v1_valid_q <= 1'b0;
    end else begin
      v1_valid_q <= issue;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      v1_gate_q      <= gate_q;
      v1_row_valid_q <= row_valid[gate_q];
      v1_armed_q     <= armed[gate_q];
      v1_restart_q   <= restart_ready[gate_q];
    end
  end

  wire [63:0] v1_since_ea = lq_sg_sub64(time_sched, walk_rdata[LQ_SGW_EA_LSB+:64]);
  wire [63:0] v1_to_change = sub64_pieces(
      next_rdata[LQ_SGN_TIME_LSB+:64], walk_rdata[LQ_SGW_EB_LSB+:64]
  );

  reg v2_valid_q;
  reg [LQ_SGATE_W-1:0] v2_gate_q;
  reg v2_row_valid_q;
  reg v2_armed_q;
  reg v2_restart_q;
  reg v2_passed_q;
  reg [63:0] v2_to_change_q;
  reg [LQ_SGW_W-1:0] v2_row_q;
  reg [LQ_SGN_W-1:0] v2_next_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v2_valid_q <= 1'b0;
    end else begin
      v2_valid_q <= v1_valid_q && !kill;
    end
  end

  always @(posedge clk) begin
    if (v1_valid_q) begin
      v2_gate_q      <= v1_gate_q;
      v2_row_valid_q <= v1_row_valid_q;
      v2_armed_q     <= v1_armed_q;
      v2_restart_q   <= v1_restart_q;
      v2_passed_q    <= !v1_since_ea[63];
      v2_to_change_q <= v1_to_change;
      v2_row_q       <= walk_rdata;
      v2_next_q      <= next_rdata;
    end
  end

  // ==========================================================================
  // V2: decide the step and read the pool entry of the new segment B
  // ==========================================================================
  wire [LQ_SGL_W-1:0] cfg_row = v2_row_q[LQ_SGL_W-1:0];
  wire [LQ_SGL_W-1:0] cfg_next = v2_next_q[LQ_SGL_W-1:0];
  wire b_new = v2_row_q[LQ_SGW_BNEW_BIT];
  wire [31:0] rem_b = v2_row_q[LQ_SGW_REMB_LSB+:32];
  wire [LQ_SGP_IDX_W-1:0] idx_b = v2_row_q[LQ_SGW_IDXB_LSB+:LQ_SGP_IDX_W];
  wire [63:0] end_a = v2_row_q[LQ_SGW_EA_LSB+:64];
  wire [63:0] end_b = v2_row_q[LQ_SGW_EB_LSB+:64];
  wire [63:0] change_time = v2_next_q[LQ_SGN_TIME_LSB+:64];
  wire [LQ_SGST_W-1:0] state_a = v2_row_q[LQ_SGW_A_LSB+:LQ_SGST_W];
  wire [LQ_SGST_W-1:0] state_b = v2_row_q[LQ_SGW_B_LSB+:LQ_SGST_W];

  // The segment after a new list's first one follows the new list.
  wire [LQ_SGL_W-1:0] cfg_run = b_new ? cfg_next : cfg_row;

  wire to_change_neg = v2_to_change_q[63];
  wire to_change_zero = (v2_to_change_q == 64'd0);
  wire to_change_small = (v2_to_change_q[63:32] == 32'd0);
  wire [31:0] to_change_low = v2_to_change_q[31:0];

  wire build_restart = v2_restart_q;
  wire build_install = !v2_restart_q && v2_armed_q && !v2_row_valid_q;
  wire build = build_restart || build_install;
  wire advance = v2_row_valid_q && !v2_restart_q && v2_passed_q;

  // cycle extension: B would start the last old cycle before the change
  wire extend = advance && v2_armed_q && (rem_b == 32'd0) && !to_change_neg && !to_change_zero &&
      to_change_small && (to_change_low < cfg_row[LQ_SGL_EXT_LSB+:32]) &&
      (to_change_low < cfg_row[LQ_SGL_CYCLE_LSB+:32]);
  wire switch_list = advance && v2_armed_q && (to_change_neg || to_change_zero || extend);
  wire new_cycle = advance && !switch_list && (rem_b == 32'd0);
  wire fetch = build || advance;

  reg [LQ_SGL_W-1:0] cfg_fetch;
  always @(*) begin
    if (build_restart) begin
      cfg_fetch = cfg_row;
    end else if (build_install || switch_list) begin
      cfg_fetch = cfg_next;
    end else begin
      cfg_fetch = cfg_run;
    end
  end

  wire [LQ_SGP_IDX_W-1:0] first = cfg_fetch[LQ_SGL_FIRST_LSB+:LQ_SGP_IDX_W];
  wire [LQ_SGP_CNT_W-1:0] count = cfg_fetch[LQ_SGL_COUNT_LSB+:LQ_SGP_CNT_W];
  wire continue_list = advance && !switch_list && !new_cycle;
  wire [LQ_SGP_IDX_W-1:0] idx_new = continue_list ? idx_b + 1'b1 : first;
  wire [LQ_SGP_CNT_W-1:0] idx_last = {1'b0, first} + count - 1'b1;
  wire last_entry = ({1'b0, idx_new} == idx_last);
  wire [31:0] room = continue_list ? rem_b : cfg_fetch[LQ_SGL_CYCLE_LSB+:32];
  wire [63:0] start_b = (build || switch_list) ? change_time : end_b;

  assign pool_rd   = v2_valid_q && fetch && !kill;
  assign pool_addr = idx_new;

  reg                    v3_valid_q;
  reg                    v3_write_q;
  reg [  LQ_SGATE_W-1:0] v3_gate_q;
  reg                    v3_last_q;
  reg                    v3_cut_q;
  reg [            31:0] v3_cut_len_q;
  reg [            31:0] v3_room_q;
  reg [            63:0] v3_start_q;
  reg [LQ_SGP_IDX_W-1:0] v3_idx_q;
  reg [            63:0] v3_start_a_q;
  reg [   LQ_SGST_W-1:0] v3_prev_q;
  reg [   LQ_SGST_W-1:0] v3_cur_q;
  reg [    LQ_SGL_W-1:0] v3_cfg_q;
  reg                    v3_b_new_q;
  reg                    v3_rebuilt_q;
  reg                    v3_installed_q;
  reg                    v3_switch_q;
  reg                    v3_started_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v3_valid_q <= 1'b0;
    end else begin
      v3_valid_q <= v2_valid_q && !kill;
    end
  end

  always @(posedge clk) begin
    if (v2_valid_q) begin
      v3_write_q     <= fetch;
      v3_gate_q      <= v2_gate_q;
      v3_last_q      <= last_entry;
      v3_cut_q       <= v2_armed_q && (new_cycle || continue_list) && to_change_small;
      v3_cut_len_q   <= to_change_low;
      v3_room_q      <= room;
      v3_start_q     <= start_b;
      v3_idx_q       <= idx_new;
      v3_start_a_q   <= build ? start_b : end_a;
      v3_prev_q      <= build ? LQ_SGST_CLOSED : state_a;
      v3_cur_q       <= build ? LQ_SGST_CLOSED : state_b;
      v3_cfg_q       <= build_install ? cfg_next : (build_restart ? cfg_row : cfg_run);
      v3_b_new_q     <= build_install || switch_list;
      v3_rebuilt_q   <= build_restart;
      v3_installed_q <= build_install;
      v3_switch_q    <= switch_list;
      v3_started_q   <= advance && b_new;
    end
  end

  // ==========================================================================
  // V3: length of B, the least of its interval, the room left in the cycle
  // and the time to the change
  // ==========================================================================
  wire [31:0] interval = pool_rdata[LQ_SGP_IVL_LSB+:32];
  wire use_interval = !v3_last_q && (interval < v3_room_q);
  wire [31:0] len_plain = use_interval ? interval : v3_room_q;
  wire cut_shorter = use_interval ? (v3_cut_len_q < interval) : (v3_cut_len_q < v3_room_q);
  wire [31:0] len_b = (v3_cut_q && cut_shorter) ? v3_cut_len_q : len_plain;

  reg v4_valid_q;
  reg v4_write_q;
  reg [LQ_SGATE_W-1:0] v4_gate_q;
  reg [31:0] v4_len_q;
  reg [31:0] v4_room_q;
  reg [63:0] v4_start_q;
  reg [LQ_SGP_IDX_W-1:0] v4_idx_q;
  reg [63:0] v4_start_a_q;
  reg [LQ_SGST_W-1:0] v4_prev_q;
  reg [LQ_SGST_W-1:0] v4_cur_q;
  reg [LQ_SGST_W-1:0] v4_next_q;
  reg [LQ_SGL_W-1:0] v4_cfg_q;
  reg v4_b_new_q;
  reg [3:0] v4_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v4_valid_q <= 1'b0;
    end else begin
      v4_valid_q <= v3_valid_q && !kill;
    end
  end

  always @(posedge clk) begin
    if (v3_valid_q) begin
      v4_write_q   <= v3_write_q;
      v4_gate_q    <= v3_gate_q;
      v4_len_q     <= len_b;
      v4_room_q    <= v3_room_q;
      v4_start_q   <= v3_start_q;
      v4_idx_q     <= v3_idx_q;
      v4_start_a_q <= v3_start_a_q;
      v4_prev_q    <= v3_prev_q;
      v4_cur_q     <= v3_cur_q;
      v4_next_q    <= pool_rdata[LQ_SGP_ST_LSB+:LQ_SGST_W];
      v4_cfg_q     <= v3_cfg_q;
      v4_b_new_q   <= v3_b_new_q;
      v4_evt_q     <= {v3_started_q, v3_switch_q, v3_installed_q, v3_rebuilt_q};
    end
  end

  // ==========================================================================
  // V4: end of B and room left after it
  // ==========================================================================
  wire [63:0] end_b_new = lq_sg_add64(v4_start_q, v4_len_q);
  wire [31:0] rem_b_new = v4_room_q - v4_len_q;

  reg  [ 3:0] v5_evt_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      v5_valid_q <= 1'b0;
    end else begin
      v5_valid_q <= v4_valid_q && !kill;
    end
  end

  always @(posedge clk) begin
    if (v4_valid_q) begin
      v5_write_q <= v4_write_q;
      v5_gate_q <= v4_gate_q;
      v5_evt_q <= v4_write_q ? v4_evt_q : 4'd0;
      v5_row_q <= {
        v4_b_new_q,
        v4_idx_q,
        rem_b_new,
        v4_next_q,
        v4_cur_q,
        v4_prev_q,
        end_b_new,
        v4_start_a_q,
        v4_start_q,
        v4_cfg_q
      };
    end
  end

  // The previous segment's start and state and the low bits of the time since
  // the end of A are not needed by the sweep.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_walk = ^{
    cfg_fetch[LQ_SGL_BASE_LSB+:64],
    cfg_fetch[LQ_SGL_EXT_LSB+:32],v1_since_ea[62:0], v2_row_q[LQ_SGW_SA_LSB+:64], v2_row_q[LQ_SGW_P_LSB+:5]};
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // V5: write back and report
  // ==========================================================================
  always @(*) begin
    evt_valid = v5_valid_q && v5_write_q && !kill;
    evt_gate = v5_gate_q;
    evt_rebuilt = v5_evt_q[0];
    evt_installed = v5_evt_q[1];
    evt_switch = v5_evt_q[2];
    evt_started = v5_evt_q[3];
    evt_eval_row = {
      v5_row_q[LQ_SGW_B_LSB+:LQ_SGST_W],
      v5_row_q[LQ_SGW_A_LSB+:LQ_SGST_W],
      v5_row_q[LQ_SGW_P_LSB+:LQ_SGST_W],
      v5_row_q[LQ_SGW_EA_LSB+:64],
      v5_row_q[LQ_SGW_SA_LSB+:64]
    };
  end

endmodule
