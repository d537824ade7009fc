// ============================================================================
// lq_psfp_meter.v : 256 dual-bucket flow meters at commit
// ============================================================================

module lq_psfp_meter (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [31:0] time_mono,
    input  wire        req_valid,
    input  wire        req_metered,
    input  wire [ 7:0] req_meter,
    input  wire [10:0] req_len,
    input  wire        req_dei,
    output reg         rsp_valid,
    output reg         rsp_drop,
    output reg         rsp_de,
    output reg  [ 1:0] rsp_colour,
    output reg         hold,
    input  wire        rb_req,
    input  wire        rb_wr,
    input  wire [11:0] rb_addr,
    input  wire [31:0] rb_wdata,
    output reg         rb_mapped,
    output reg  [31:0] rb_rdata,
    output reg         init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"
  `include "lq_meter.vh"

  localparam integer NM = LQ_NMETER;
  localparam integer MW = LQ_METER_W;
  localparam integer TW = LQ_MTR_TAT_W;
  localparam integer DW = LQ_MTR_TOL_W + 1;
  localparam integer PW = LQ_MTR_PROD_W;
  localparam integer CRW = LQ_MTR_CREDIT_W;
  localparam integer CW = LQ_MTR_CNT_W;
  localparam integer FW = LQ_MTR_FRAC_W;
  localparam [CRW-1:0] CREDIT_CAP = {1'b1, {(CRW - 1) {1'b0}}};

  localparam integer SW = LQ_MSTATE_W;

  // ==========================================================================
  // Meter flags
  // ==========================================================================
  // The sweep and the commands change these too, so they stay in flops
  // beside the state RAM.
  reg  [       NM-1:0] expc_q;
  reg  [       NM-1:0] expe_q;
  reg  [       NM-1:0] marked_q;

  // ==========================================================================
  // Command registers
  // ==========================================================================
  reg  [       MW-1:0] addr_q;
  reg  [         23:0] cir_q;
  reg  [         23:0] cbs_q;
  reg  [         23:0] eir_q;
  reg  [         23:0] ebs_q;
  reg  [          4:0] cfg_q;
  reg                  marked_rd_q;
  reg  [       MW-1:0] cnt_meter_q;
  reg  [          1:0] cnt_colour_q;
  reg  [       CW-1:0] cnt_data_q;
  reg  [          2:0] cmd_state_q;
  reg                  op_write_q;
  reg                  op_count_q;
  reg                  hold_seen_q;
  reg  [       MW-1:0] init_idx_q;

  wire                 busy = (cmd_state_q != LQ_MCMD_IDLE);
  wire                 calc_done;
  wire [         31:0] calc_inc_c;
  wire [         31:0] calc_inc_e;
  wire [         45:0] calc_tol_c;
  wire [         45:0] calc_tol_e;
  wire [         31:0] calc_ratio;

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================
  // request R with both RAM reads, state and length products M1, bucket
  // tests and credit product M2, colour M3, state write M4, written row kept
  // one more cycle in M5
  reg                  valid_m1;
  reg                  metered_m1;
  reg  [       MW-1:0] meter_m1;
  reg  [         10:0] len_m1;
  (* keep *)
  reg  [         10:0] len_e_m1;
  reg                  dei_m1;
  reg  [         31:0] time_m1;

  reg                  valid_m2;
  reg                  metered_m2;
  reg  [       MW-1:0] meter_m2;
  reg                  dei_m2;
  reg  [         31:0] time_m2;
  reg                  full_pos_m2;
  reg                  full_sat_m2;
  reg  [         29:0] full_ns_m2;
  reg  [       SW-1:0] row_m2;
  reg                  exp_c_m2;
  reg                  exp_e_m2;
  reg                  marked_m2;
  reg  [          4:0] cfg_m2;
  reg                  zero_c_m2;
  reg                  zero_e_m2;
  reg  [         45:0] tol_c_m2;
  reg  [         45:0] tol_e_m2;
  reg  [         31:0] ratio_m2;
  reg  [       PW-1:0] prod_c_m2;
  reg  [       PW-1:0] prod_e_m2;

  reg                  valid_m3;
  reg                  metered_m3;
  reg  [       MW-1:0] meter_m3;
  reg                  dei_m3;
  reg  [         31:0] time_m3;
  reg  [          4:0] cfg_m3;
  reg                  conform_c_m3;
  reg                  room_e_m3;
  reg  [         47:0] need_e_m3;
  reg  [       DW-1:0] deficit_e_m3;
  reg  [         47:0] base_c_m3;
  reg  [         47:0] green_c_m3;
  reg  [         47:0] base_e_m3;
  reg  [         47:0] yellow_e_m3;
  reg  [         47:0] now_yellow_m3;
  reg                  credit_on_m3;
  reg                  credit_sat_m3;
  reg  [         61:0] credit_prod_m3;
  reg                  marked_m3;
  reg                  exp_c_m3;
  reg  [       TW-1:0] tatc_m3;
  reg  [       TW-1:0] tate_m3;
  reg  [       CW-1:0] green_count_m3;
  reg  [       CW-1:0] yellow_count_m3;
  reg  [       CW-1:0] red_count_m3;

  reg                  write_m4;
  reg  [       MW-1:0] meter_m4;
  reg  [       SW-1:0] row_m4;
  reg                  write_c_m4;
  reg                  write_e_m4;
  reg                  set_marked_m4;

  reg                  write_m5;
  reg  [       MW-1:0] meter_m5;
  reg  [       SW-1:0] row_m5;

  // ==========================================================================
  // Configuration RAM
  // ==========================================================================
  // Read in the request cycle with the state RAM, so that the length
  // products can be formed in M1.
  wire                 apply = (cmd_state_q == LQ_MCMD_APPLY);
  wire                 cfg_read = req_valid && req_metered;

  reg                  ram_en;
  reg                  ram_we;
  reg  [       MW-1:0] ram_addr;
  reg  [LQ_MROW_W-1:0] ram_wdata;
  wire [LQ_MROW_W-1:0] ram_rdata;

  always @(*) begin
    ram_en = 1'b0;
    ram_we = 1'b0;
    ram_addr = req_meter;
    ram_wdata = {
      calc_ratio, calc_tol_e, calc_tol_c, calc_inc_e, calc_inc_c, cfg_q, ebs_q, eir_q, cbs_q, cir_q
    };
    if (!init_done) begin
      ram_en    = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_idx_q;
      ram_wdata = {LQ_MROW_W{1'b0}};
    end else if (cfg_read) begin
      ram_en = 1'b1;
    end else if (apply && !op_count_q) begin
      ram_en   = 1'b1;
      ram_we   = op_write_q;
      ram_addr = addr_q;
    end
  end

  lq_ram_1p #(
      .DEPTH(NM),
      .WIDTH(LQ_MROW_W)
  ) u_cfg_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // State RAM: arrival times and counters
  // ==========================================================================
  // A metered request has the read port first, then a counter read, and the
  // sweep takes every cycle left over.
  reg  [MW-1:0] sweep_idx_q;
  wire          req_read = req_valid && req_metered;
  wire          count_read = apply && op_count_q;
  wire          sweep_read = init_done && !req_read && !count_read;

  reg  [MW-1:0] state_raddr;
  always @(*) begin
    state_raddr = sweep_idx_q;
    if (req_read) begin
      state_raddr = req_meter;
    end else if (count_read) begin
      state_raddr = cnt_meter_q;
    end
  end

  wire          state_ren = req_read || count_read || sweep_read;
  wire          state_wen = !init_done || write_m4;
  wire [MW-1:0] state_waddr = init_done ? meter_m4 : init_idx_q;
  wire [SW-1:0] state_wdata = init_done ? row_m4 : {SW{1'b0}};
  wire [SW-1:0] state_rdata;

  lq_ram_1r1w #(
      .DEPTH(NM),
      .WIDTH(SW)
  ) u_state_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .ren  (state_ren),
      .raddr(state_raddr),
      .rdata(state_rdata),
      .wen  (state_wen),
      .waddr(state_waddr),
      .wdata(state_wdata)
  );

  // ==========================================================================
  // Stage M1: state of the frame's meter, committed bucket's full time
  // ==========================================================================
  // The RAM read misses the rows of the frames two to four cycles ahead on
  // the same meter. Three ahead writes in this cycle and four ahead wrote in
  // the cycle of the read, so their rows come from M4 and M5 here. Two ahead
  // is still deciding, so its new row is loaded into M2 at the end of this
  // cycle.
  wire write_ok_m3;
  wire write_c_m3;
  wire write_e_m3;
  wire set_marked_m3;
  wire green_m3;
  wire [SW-1:0] row_m3;
  wire ahead_m3 = write_ok_m3 && (meter_m3 == meter_m1);
  wire near_m4 = write_m4 && (meter_m4 == meter_m1);
  wire near_m5 = write_m5 && (meter_m5 == meter_m1);

  reg [SW-1:0] row_m1;
  reg exp_c_m1;
  reg exp_e_m1;
  reg marked_m1;
  always @(*) begin
    row_m1    = state_rdata;
    exp_c_m1  = expc_q[meter_m1];
    exp_e_m1  = expe_q[meter_m1];
    marked_m1 = marked_q[meter_m1];
    if (near_m4) begin
      row_m1 = row_m4;
      if (write_c_m4) begin
        exp_c_m1 = 1'b0;
      end
      if (write_e_m4) begin
        exp_e_m1 = 1'b0;
      end
      if (set_marked_m4) begin
        marked_m1 = 1'b1;
      end
    end else if (near_m5) begin
      row_m1 = row_m5;
    end
  end

  // The credit needs the full time before the frame two ahead has its
  // colour, so the committed TAT is taken from each value that frame can
  // write, and the difference is picked by its colour at the end of the
  // cycle. Here and in M2 and M3 the arms of such a late choice are kept
  // apart, because synthesis would otherwise share one adder behind the
  // choice.
  wire [TW-1:0] now_m1 = {time_m1, {FW{1'b0}}};
  wire [TW-1:0] tatc_m1 = row_m1[LQ_MSTATE_TATC_LSB+:TW];
  (* keep *) wire [TW-1:0] full_row_m1 = now_m1 - tatc_m1;
  (* keep *) wire [TW-1:0] full_kept_m1 = now_m1 - tatc_m3;
  (* keep *) wire [TW-1:0] full_reset_m1 = now_m1 - base_c_m3;
  (* keep *) wire [TW-1:0] full_green_m1 = now_m1 - green_c_m3;

  reg [TW-1:0] full_m1;
  reg full_live_m1;
  reg full_exp_m1;
  always @(*) begin
    full_m1      = full_row_m1;
    full_live_m1 = (now_m1 != tatc_m1);
    full_exp_m1  = exp_c_m1;
    if (ahead_m3 && write_c_m3) begin
      full_m1      = green_m3 ? full_green_m1 : full_reset_m1;
      full_live_m1 = green_m3 ? (now_m1 != green_c_m3) : (now_m1 != base_c_m3);
      full_exp_m1  = 1'b0;
    end else if (ahead_m3) begin
      full_m1      = full_kept_m1;
      full_live_m1 = (now_m1 != tatc_m3);
      full_exp_m1  = exp_c_m3;
    end
  end

  wire full_pos_m1 = !full_m1[TW-1] && full_live_m1;

  // Configuration and length products. Each product has its own copy of
  // the length, kept apart, to halve the fan-out of the length bits.
  wire [4:0] cfg_m1 = ram_rdata[LQ_MROW_CFG_LSB+:LQ_MTR_CFG_W];
  wire [31:0] inc_c_m1 = ram_rdata[LQ_MROW_INCC_LSB+:LQ_MTR_INC_W];
  wire [31:0] inc_e_m1 = ram_rdata[LQ_MROW_INCE_LSB+:LQ_MTR_INC_W];
  wire [45:0] tol_c_m1 = ram_rdata[LQ_MROW_TOLC_LSB+:LQ_MTR_TOL_W];
  wire [45:0] tol_e_m1 = ram_rdata[LQ_MROW_TOLE_LSB+:LQ_MTR_TOL_W];
  wire [31:0] ratio_m1 = ram_rdata[LQ_MROW_RATIO_LSB+:LQ_MTR_RATIO_W];
  wire [PW-1:0] prod_c_m1 = len_m1 * inc_c_m1;
  wire [PW-1:0] prod_e_m1 = len_e_m1 * inc_e_m1;

  // ==========================================================================
  // Stage M2: deficits, bucket tests, new TATs, coupling credit product
  // ==========================================================================
  wire [TW-1:0] tatc_m2 = row_m2[LQ_MSTATE_TATC_LSB+:TW];
  wire [TW-1:0] tate_m2 = row_m2[LQ_MSTATE_TATE_LSB+:TW];

  wire [TW-1:0] now_m2 = {time_m2, {FW{1'b0}}};
  wire [TW-1:0] ahead_c_m2 = tatc_m2 - now_m2;
  wire [TW-1:0] ahead_e_m2 = tate_m2 - now_m2;
  wire [TW-1:0] prod_c_wide_m2 = {{(TW - PW) {1'b0}}, prod_c_m2};
  wire [TW-1:0] prod_e_wide_m2 = {{(TW - PW) {1'b0}}, prod_e_m2};

  // a TAT behind the count, or expired, is a full bucket
  wire idle_c_m2 = exp_c_m2 || ahead_c_m2[TW-1];
  wire idle_e_m2 = exp_e_m2 || ahead_e_m2[TW-1];
  wire [DW-1:0] deficit_c_m2 = idle_c_m2 ? {DW{1'b0}} : ahead_c_m2[DW-1:0];
  wire [DW-1:0] deficit_e_m2 = idle_e_m2 ? {DW{1'b0}} : ahead_e_m2[DW-1:0];
  wire [47:0] head_c_m2 = {2'b00, tol_c_m2} - prod_c_wide_m2;
  wire conform_c_m2 = !zero_c_m2 && !head_c_m2[47] && (head_c_m2[DW-1:0] >= deficit_c_m2);

  // t + D, with and without the length product
  (* keep *) wire [TW-1:0] now_green_m2 = now_m2 + prod_c_wide_m2;
  (* keep *) wire [TW-1:0] tatc_green_m2 = tatc_m2 + prod_c_wide_m2;
  (* keep *) wire [TW-1:0] now_yellow_m2 = now_m2 + prod_e_wide_m2;
  (* keep *) wire [TW-1:0] tate_yellow_m2 = tate_m2 + prod_e_wide_m2;
  wire [TW-1:0] base_c_m2 = idle_c_m2 ? now_m2 : tatc_m2;
  wire [TW-1:0] green_c_m2 = idle_c_m2 ? now_green_m2 : tatc_green_m2;
  wire [TW-1:0] base_e_m2 = idle_e_m2 ? now_m2 : tate_m2;
  wire [TW-1:0] yellow_e_m2 = idle_e_m2 ? now_yellow_m2 : tate_yellow_m2;

  // The excess bucket conforms when its deficit less its headroom is no
  // more than the credit. That difference is formed here from the TAT
  // itself, beside the deficit, so that M3 only compares it with the
  // product.
  wire room_e_m2 = !zero_e_m2 && ({2'b00, tol_e_m2} >= prod_e_wide_m2);
  (* keep *) wire [47:0] need_busy_m2 = tate_m2 - now_m2 - {2'b00, tol_e_m2} + prod_e_wide_m2;
  (* keep *) wire [47:0] need_idle_m2 = prod_e_wide_m2 - {2'b00, tol_e_m2};
  wire [47:0] need_e_m2 = idle_e_m2 ? need_idle_m2 : need_busy_m2;

  wire [61:0] credit_prod_m2 = full_ns_m2 * ratio_m2;

  // ==========================================================================
  // Stage M3: colour and the new row
  // ==========================================================================
  wire [TW-1:0] now_m3 = {time_m3, {FW{1'b0}}};
  wire enabled_m3 = valid_m3 && metered_m3 && cfg_m3[LQ_MTR_CFGB_ENABLE];
  wire coupled_m3 = cfg_m3[LQ_MTR_CFGB_COUPLING];
  wire marked_red_m3 = cfg_m3[LQ_MTR_CFGB_MARKALL] && marked_m3;
  wire arrive_yellow_m3 = cfg_m3[LQ_MTR_CFGB_AWARE] && dei_m3;

  // Credit C: 0 without a full time or ratio, else the product capped at
  // 2^46. The compares with the product stand for compares with C.
  wire credit_cap_m3 = credit_sat_m3 || (credit_prod_m3[61:CRW-1] != {(62 - CRW + 1) {1'b0}});
  wire [CRW-1:0] credit_m3 = !credit_on_m3 ? {CRW{1'b0}} :
                             credit_cap_m3 ? CREDIT_CAP : {1'b0, credit_prod_m3[CRW-2:0]};
  wire need_none_m3 = need_e_m3[47] || (need_e_m3 == 48'd0);
  wire need_cap_m3 = need_e_m3[47] || !need_e_m3[DW-1] || (need_e_m3[DW-2:0] == {(DW - 1) {1'b0}});
  wire need_met_m3 = need_none_m3 || (credit_on_m3 && need_cap_m3 &&
                     (credit_sat_m3 || ({{(62 - DW) {1'b0}}, need_e_m3[DW-1:0]} <= credit_prod_m3)));
  wire short_e_m3 = coupled_m3 && credit_on_m3 && !deficit_e_m3[DW-1] &&
                    (credit_sat_m3 || ({{(62 - DW) {1'b0}}, deficit_e_m3} < credit_prod_m3));

  wire conform_e_m3 = room_e_m3 && (coupled_m3 ? need_met_m3 : need_none_m3);

  assign green_m3 = enabled_m3 && !marked_red_m3 && !arrive_yellow_m3 && conform_c_m3;
  wire yellow_m3 = enabled_m3 && !marked_red_m3 && !green_m3 && conform_e_m3;
  wire red_m3 = enabled_m3 && !green_m3 && !yellow_m3;
  assign write_ok_m3 = enabled_m3;
  assign write_c_m3  = green_m3 || (yellow_m3 && coupled_m3);
  assign write_e_m3 = yellow_m3 || (green_m3 && coupled_m3);
  assign set_marked_m3 = red_m3 && cfg_m3[LQ_MTR_CFGB_MARKALL];
  wire drop_m3 = red_m3 || (yellow_m3 && cfg_m3[LQ_MTR_CFGB_DROPY]);

  // With coupling the excess deficit is max(0, De - C). When C covers it
  // the new TAT starts from t.
  wire [TW-1:0] credit_wide_m3 = coupled_m3 ? {{(TW - CRW) {1'b0}}, credit_m3} : {TW{1'b0}};
  (* keep *) wire [TW-1:0] base_e_less_m3 = base_e_m3 - credit_wide_m3;
  (* keep *) wire [TW-1:0] yellow_e_less_m3 = yellow_e_m3 - credit_wide_m3;
  wire [TW-1:0] tatc_new_m3 = green_m3 ? green_c_m3 : base_c_m3;
  wire [TW-1:0] tate_new_m3 = short_e_m3 ? (yellow_m3 ? now_yellow_m3 : now_m3) :
                              yellow_m3 ? yellow_e_less_m3 : base_e_less_m3;

  // Counts are read, raised and written back whole with the row, so a
  // count is lost only if a row is, and the bypass covers every row.
  wire [CW-1:0] green_next_m3 = green_count_m3 + {{(CW - 1) {1'b0}}, green_m3};
  wire [CW-1:0] yellow_next_m3 = yellow_count_m3 + {{(CW - 1) {1'b0}}, yellow_m3};
  wire [CW-1:0] red_next_m3 = red_count_m3 + {{(CW - 1) {1'b0}}, red_m3};

  assign row_m3 = {
    red_next_m3,
    yellow_next_m3,
    green_next_m3,
    write_e_m3 ? tate_new_m3 : tate_m3,
    write_c_m3 ? tatc_new_m3 : tatc_m3
  };

  // ==========================================================================
  // Sweep
  // ==========================================================================
  // One meter per free read cycle. A TAT whose top byte lies 65 to 127
  // steps of 2^24 ns behind the count is more than 2^30 ns behind and not
  // ahead. A row written in the cycle of its read is skipped, and a commit
  // that writes the row in the cycle of the verdict overrides it.
  reg sweep_valid_q;
  reg sweep_clash_q;
  reg [MW-1:0] sweep_meter_q;
  wire [7:0] sweep_gap_c = time_mono[31:24] - state_rdata[LQ_MSTATE_TATC_LSB+40+:8];
  wire [7:0] sweep_gap_e = time_mono[31:24] - state_rdata[LQ_MSTATE_TATE_LSB+40+:8];
  wire sweep_use = sweep_valid_q && !sweep_clash_q;
  wire sweep_exp_c = sweep_use && (sweep_gap_c >= LQ_MTR_EXPIRE_LO) &&
      (sweep_gap_c <= LQ_MTR_EXPIRE_HI);
  wire sweep_exp_e = sweep_use && (sweep_gap_e >= LQ_MTR_EXPIRE_LO) &&
      (sweep_gap_e <= LQ_MTR_EXPIRE_HI);

  always @(posedge clk) begin
    sweep_meter_q <= sweep_idx_q;
  end

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1      <= 1'b0;
      valid_m2      <= 1'b0;
      valid_m3      <= 1'b0;
      rsp_valid     <= 1'b0;
      rsp_drop      <= 1'b0;
      rsp_de        <= 1'b0;
      rsp_colour    <= LQ_COLOUR_NONE;
      write_m4      <= 1'b0;
      write_c_m4    <= 1'b0;
      write_e_m4    <= 1'b0;
      set_marked_m4 <= 1'b0;
      write_m5      <= 1'b0;
      sweep_idx_q   <= {MW{1'b0}};
      sweep_valid_q <= 1'b0;
      sweep_clash_q <= 1'b0;
    end else begin
      valid_m1 <= req_valid;
      valid_m2 <= valid_m1;
      valid_m3 <= valid_m2;
      rsp_valid <= valid_m3;
      rsp_drop <= enabled_m3 && drop_m3;
      rsp_de <= yellow_m3 && !drop_m3;
      rsp_colour <= !enabled_m3 ? LQ_COLOUR_NONE : green_m3 ? LQ_COLOUR_GREEN :
                    yellow_m3 ? LQ_COLOUR_YELLOW : LQ_COLOUR_RED;
      write_m4 <= write_ok_m3;
      write_c_m4 <= write_c_m3;
      write_e_m4 <= write_e_m3;
      set_marked_m4 <= set_marked_m3;
      write_m5 <= write_m4;

      sweep_valid_q <= sweep_read;
      sweep_clash_q <= state_wen && (state_waddr == sweep_idx_q);
      if (sweep_read) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    metered_m1      <= req_metered;
    meter_m1        <= req_meter;
    len_m1          <= req_len;
    len_e_m1        <= req_len;
    dei_m1          <= req_dei;
    time_m1         <= time_mono;

    metered_m2      <= metered_m1;
    meter_m2        <= meter_m1;
    dei_m2          <= dei_m1;
    time_m2         <= time_m1;
    full_pos_m2     <= full_exp_m1 || full_pos_m1;
    full_sat_m2     <= full_exp_m1 || (full_pos_m1 && full_m1[TW-2]);
    full_ns_m2      <= full_m1[FW+:LQ_MTR_DELTA_W];
    row_m2          <= ahead_m3 ? row_m3 : row_m1;
    exp_c_m2        <= (ahead_m3 && write_c_m3) ? 1'b0 : exp_c_m1;
    exp_e_m2        <= (ahead_m3 && write_e_m3) ? 1'b0 : exp_e_m1;
    marked_m2       <= marked_m1 || (ahead_m3 && set_marked_m3);
    cfg_m2          <= cfg_m1;
    zero_c_m2       <= (inc_c_m1 == 32'd0);
    zero_e_m2       <= (inc_e_m1 == 32'd0);
    tol_c_m2        <= tol_c_m1;
    tol_e_m2        <= tol_e_m1;
    ratio_m2        <= ratio_m1;
    prod_c_m2       <= prod_c_m1;
    prod_e_m2       <= prod_e_m1;

    metered_m3      <= metered_m2;
    meter_m3        <= meter_m2;
    dei_m3          <= dei_m2;
    time_m3         <= time_m2;
    cfg_m3          <= cfg_m2;
    conform_c_m3    <= conform_c_m2;
    room_e_m3       <= room_e_m2;
    need_e_m3       <= need_e_m2;
    deficit_e_m3    <= deficit_e_m2;
    base_c_m3       <= base_c_m2;
    green_c_m3      <= green_c_m2;
    base_e_m3       <= base_e_m2;
    yellow_e_m3     <= yellow_e_m2;
    now_yellow_m3   <= now_yellow_m2;
    credit_on_m3    <= full_pos_m2 && (ratio_m2 != 32'd0);
    credit_sat_m3   <= full_sat_m2;
    credit_prod_m3  <= credit_prod_m2;
    marked_m3       <= marked_m2;
    exp_c_m3        <= exp_c_m2;
    tatc_m3         <= tatc_m2;
    tate_m3         <= tate_m2;
    green_count_m3  <= row_m2[LQ_MSTATE_GREEN_LSB+:CW];
    yellow_count_m3 <= row_m2[LQ_MSTATE_YELLOW_LSB+:CW];
    red_count_m3    <= row_m2[LQ_MSTATE_RED_LSB+:CW];

    meter_m4        <= meter_m3;
    row_m4          <= row_m3;

    meter_m5        <= meter_m4;
    row_m5          <= row_m4;
  end

  // ==========================================================================
  // Flag updates
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expc_q   <= {NM{1'b1}};
      expe_q   <= {NM{1'b1}};
      marked_q <= {NM{1'b0}};
    end else begin
      if (sweep_exp_c) begin
        expc_q[sweep_meter_q] <= 1'b1;
      end
      if (sweep_exp_e) begin
        expe_q[sweep_meter_q] <= 1'b1;
      end

      // a commit's write overrides the sweep's verdict on the old TAT
      if (write_c_m4) begin
        expc_q[meter_m4] <= 1'b0;
      end
      if (write_e_m4) begin
        expe_q[meter_m4] <= 1'b0;
      end
      if (set_marked_m4) begin
        marked_q[meter_m4] <= 1'b1;
      end

      // meter write: full buckets, marked flag clear
      if (apply && op_write_q) begin
        expc_q[addr_q]   <= 1'b1;
        expe_q[addr_q]   <= 1'b1;
        marked_q[addr_q] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Commands
  // ==========================================================================
  lq_psfp_meter_calc u_calc (
      .clk  (clk),
      .rst_n(rst_n),
      .start(rb_req && rb_wr && !busy && (rb_addr == LQ_MTR_CMD[11:0]) && rb_wdata[0]),
      .cir  (cir_q),
      .cbs  (cbs_q),
      .eir  (eir_q),
      .ebs  (ebs_q),
      .done (calc_done),
      .inc_c(calc_inc_c),
      .inc_e(calc_inc_e),
      .tol_c(calc_tol_c),
      .tol_e(calc_tol_e),
      .ratio(calc_ratio)
  );

  wire pipe_empty = !req_valid && !valid_m1 && !valid_m2 && !valid_m3 && !rsp_valid;
  wire wr = rb_req && rb_wr && rb_mapped && !busy;

  reg [CW-1:0] cnt_pick;
  always @(*) begin
    case (cnt_colour_q)
      2'd0:    cnt_pick = state_rdata[LQ_MSTATE_GREEN_LSB+:CW];
      2'd1:    cnt_pick = state_rdata[LQ_MSTATE_YELLOW_LSB+:CW];
      2'd2:    cnt_pick = state_rdata[LQ_MSTATE_RED_LSB+:CW];
      default: cnt_pick = {CW{1'b0}};
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addr_q       <= {MW{1'b0}};
      cir_q        <= 24'd0;
      cbs_q        <= 24'd0;
      eir_q        <= 24'd0;
      ebs_q        <= 24'd0;
      cfg_q        <= 5'd0;
      marked_rd_q  <= 1'b0;
      cnt_meter_q  <= {MW{1'b0}};
      cnt_colour_q <= 2'd0;
      cnt_data_q   <= {CW{1'b0}};
      cmd_state_q  <= LQ_MCMD_IDLE;
      op_write_q   <= 1'b0;
      op_count_q   <= 1'b0;
      hold         <= 1'b0;
      hold_seen_q  <= 1'b0;
      init_idx_q   <= {MW{1'b0}};
      init_done    <= 1'b0;
    end else begin
      if (!init_done) begin
        init_idx_q <= init_idx_q + 1'b1;
        init_done  <= (init_idx_q == {MW{1'b1}});
      end
      hold_seen_q <= hold;

      if (wr) begin
        case (rb_addr)
          LQ_MTR_ADDR[11:0]: addr_q <= rb_wdata[MW-1:0];
          LQ_MTR_CIR[11:0]:  cir_q <= rb_wdata[23:0];
          LQ_MTR_CBS[11:0]:  cbs_q <= rb_wdata[23:0];
          LQ_MTR_EIR[11:0]:  eir_q <= rb_wdata[23:0];
          LQ_MTR_EBS[11:0]:  ebs_q <= rb_wdata[23:0];
          LQ_MTR_CFG[11:0]:  cfg_q <= rb_wdata[4:0];
          LQ_MTR_CNT_ADDR[11:0]: begin
            cnt_meter_q  <= rb_wdata[MW-1:0];
            cnt_colour_q <= rb_wdata[9:8];
            op_count_q   <= 1'b1;
            op_write_q   <= 1'b0;
            cmd_state_q  <= LQ_MCMD_DRAIN;
            hold         <= 1'b1;
          end
          LQ_MTR_CMD[11:0]: begin
            op_count_q  <= 1'b0;
            op_write_q  <= rb_wdata[0];
            cmd_state_q <= rb_wdata[0] ? LQ_MCMD_CALC : LQ_MCMD_DRAIN;
            hold        <= !rb_wdata[0];
          end
          default:           ;
        endcase
      end

      case (cmd_state_q)
        LQ_MCMD_CALC: begin
          if (calc_done) begin
            cmd_state_q <= LQ_MCMD_DRAIN;
            hold        <= 1'b1;
          end
        end
        LQ_MCMD_DRAIN: begin
          if (hold_seen_q && pipe_empty && init_done) begin
            cmd_state_q <= LQ_MCMD_APPLY;
          end
        end
        LQ_MCMD_APPLY: begin
          if (op_count_q) begin
            cmd_state_q <= LQ_MCMD_COUNT;
            hold        <= 1'b0;
          end else if (op_write_q) begin
            marked_rd_q <= 1'b0;
            cmd_state_q <= LQ_MCMD_IDLE;
            hold        <= 1'b0;
          end else begin
            cmd_state_q <= LQ_MCMD_FETCH;
            hold        <= 1'b0;
          end
        end
        LQ_MCMD_COUNT: begin
          cnt_data_q  <= cnt_pick;
          cmd_state_q <= LQ_MCMD_IDLE;
        end
        LQ_MCMD_FETCH: begin
          cir_q       <= ram_rdata[LQ_MROW_CIR_LSB+:24];
          cbs_q       <= ram_rdata[LQ_MROW_CBS_LSB+:24];
          eir_q       <= ram_rdata[LQ_MROW_EIR_LSB+:24];
          ebs_q       <= ram_rdata[LQ_MROW_EBS_LSB+:24];
          cfg_q       <= ram_rdata[LQ_MROW_CFG_LSB+:LQ_MTR_CFG_W];
          marked_rd_q <= marked_q[addr_q];
          cmd_state_q <= LQ_MCMD_IDLE;
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Register window
  // ==========================================================================
  always @(*) begin
    rb_mapped = 1'b1;
    rb_rdata  = 32'd0;
    case (rb_addr)
      LQ_MTR_ADDR[11:0]:     rb_rdata = {{(32 - MW) {1'b0}}, addr_q};
      LQ_MTR_CIR[11:0]:      rb_rdata = {8'd0, cir_q};
      LQ_MTR_CBS[11:0]:      rb_rdata = {8'd0, cbs_q};
      LQ_MTR_EIR[11:0]:      rb_rdata = {8'd0, eir_q};
      LQ_MTR_EBS[11:0]:      rb_rdata = {8'd0, ebs_q};
      LQ_MTR_CFG[11:0]:      rb_rdata = {26'd0, marked_rd_q, cfg_q};
      LQ_MTR_CMD[11:0]:      rb_rdata = 32'd0;
      LQ_MTR_STATUS[11:0]:   rb_rdata = {31'd0, busy};
      LQ_MTR_CNT_ADDR[11:0]: rb_rdata = {22'd0, cnt_colour_q, cnt_meter_q};
      LQ_MTR_CNT_DATA[11:0]: rb_rdata = cnt_data_q;
      default:               rb_mapped = 1'b0;
    endcase
  end

  // fields above the meter widths, and the fraction of the full time
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_meter = ^{rb_wdata[31:24], full_m1[FW-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
