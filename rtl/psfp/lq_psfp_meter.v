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

  // ==========================================================================
  // Meter state: flops, because every metered commit reads and writes it
  // ==========================================================================
  reg  [       TW-1:0] tatc_q                                 [0:NM-1];
  reg  [       TW-1:0] tate_q                                 [0:NM-1];
  reg  [       NM-1:0] expc_q;
  reg  [       NM-1:0] expe_q;
  reg  [       NM-1:0] marked_q;
  reg  [       CW-1:0] cnt_green_q                            [0:NM-1];
  reg  [       CW-1:0] cnt_yellow_q                           [0:NM-1];
  reg  [       CW-1:0] cnt_red_q                              [0:NM-1];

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
  // request stage R, read stage M1, decision stage M2
  reg                  valid_m1;
  reg                  metered_m1;
  reg  [       MW-1:0] meter_m1;
  reg  [         10:0] len_m1;
  reg                  dei_m1;
  reg  [         31:0] time_m1;
  reg                  full_pos_m1;
  reg                  full_sat_m1;
  reg  [         29:0] full_ns_m1;

  reg                  valid_m2;
  reg                  metered_m2;
  reg  [       MW-1:0] meter_m2;
  reg                  dei_m2;
  reg  [         31:0] time_m2;
  reg  [          4:0] cfg_m2;
  reg                  zero_c_m2;
  reg                  zero_e_m2;
  reg  [       PW-1:0] prod_c_m2;
  reg  [       PW-1:0] prod_e_m2;
  reg  [       DW-1:0] deficit_c_m2;
  reg  [       DW-1:0] deficit_e_m2;
  reg  [         47:0] head_c_m2;
  reg  [         47:0] head_e_m2;
  reg  [      CRW-1:0] credit_m2;
  reg                  marked_m2;
  reg  [       CW-1:0] next_green_m2;
  reg  [       CW-1:0] next_yellow_m2;
  reg  [       CW-1:0] next_red_m2;

  // ==========================================================================
  // Configuration RAM
  // ==========================================================================
  wire                 apply = (cmd_state_q == LQ_MCMD_APPLY);
  wire                 req_read = req_valid && req_metered;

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
    end else if (req_read) begin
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
  // Stage R: the committed bucket's full time
  // ==========================================================================
  wire [TW-1:0] now_r = {time_mono, {FW{1'b0}}};

  // The frame two cycles ahead on the same meter writes its committed TAT
  // at the end of this cycle, so its result is rebuilt here from its own
  // registers instead of being read.
  wire ahead_same = valid_m2 && metered_m2 && (meter_m2 == req_meter);
  wire ahead_write_c;
  wire ahead_green;
  wire [TW-1:0] gap_r = {time_mono - time_m2, {FW{1'b0}}};
  wire [TW-1:0] full_stored_r = now_r - tatc_q[req_meter];
  wire [TW-1:0] full_ahead_r = gap_r - {{(TW - DW) {1'b0}}, deficit_c_m2};
  wire [TW-1:0] full_green_r = full_ahead_r - {{(TW - PW) {1'b0}}, prod_c_m2};

  reg [TW-1:0] full_r;
  reg full_exp_r;
  always @(*) begin
    full_r     = full_stored_r;
    full_exp_r = expc_q[req_meter];
    if (ahead_same && ahead_write_c) begin
      full_r     = ahead_green ? full_green_r : full_ahead_r;
      full_exp_r = 1'b0;
    end
  end

  wire full_pos_r = !full_r[TW-1] && (full_r != {TW{1'b0}});

  // ==========================================================================
  // Stage M1: configuration, length products, state read, coupling credit
  // ==========================================================================
  wire [4:0] cfg_m1 = ram_rdata[LQ_MROW_CFG_LSB+:LQ_MTR_CFG_W];
  wire [31:0] inc_c_m1 = ram_rdata[LQ_MROW_INCC_LSB+:LQ_MTR_INC_W];
  wire [31:0] inc_e_m1 = ram_rdata[LQ_MROW_INCE_LSB+:LQ_MTR_INC_W];
  wire [45:0] tol_c_m1 = ram_rdata[LQ_MROW_TOLC_LSB+:LQ_MTR_TOL_W];
  wire [45:0] tol_e_m1 = ram_rdata[LQ_MROW_TOLE_LSB+:LQ_MTR_TOL_W];
  wire [31:0] ratio_m1 = ram_rdata[LQ_MROW_RATIO_LSB+:LQ_MTR_RATIO_W];
  wire zero_c_m1 = (inc_c_m1 == 32'd0);
  wire zero_e_m1 = (inc_e_m1 == 32'd0);
  wire [PW-1:0] prod_c_m1 = len_m1 * inc_c_m1;
  wire [PW-1:0] prod_e_m1 = len_m1 * inc_e_m1;

  // Only the counters are read for a counter command, so the arrival times
  // take the frame's own index with no command state in front of the read.
  wire [MW-1:0] read_idx = (apply && op_count_q) ? cnt_meter_q : meter_m1;
  wire [TW-1:0] tatc_m1 = tatc_q[meter_m1];
  wire [TW-1:0] tate_m1 = tate_q[meter_m1];
  wire [CW-1:0] green_m1 = cnt_green_q[read_idx];
  wire [CW-1:0] yellow_m1 = cnt_yellow_q[read_idx];
  wire [CW-1:0] red_m1 = cnt_red_q[read_idx];
  wire [TW-1:0] now_m1 = {time_m1, {FW{1'b0}}};
  wire [TW-1:0] ahead_c_m1 = tatc_m1 - now_m1;
  wire [TW-1:0] ahead_e_m1 = tate_m1 - now_m1;

  // a TAT behind the count, or expired, is a full bucket
  wire [DW-1:0] deficit_c_m1 = (expc_q[meter_m1] || ahead_c_m1[TW-1]) ? {DW{1'b0}} :
                                                                         ahead_c_m1[DW-1:0];
  wire [DW-1:0] deficit_e_m1 = (expe_q[meter_m1] || ahead_e_m1[TW-1]) ? {DW{1'b0}} :
                                                                         ahead_e_m1[DW-1:0];
  wire [47:0] head_c_m1 = {2'b00, tol_c_m1} - {{(48 - PW) {1'b0}}, prod_c_m1};
  wire [47:0] head_e_m1 = {2'b00, tol_e_m1} - {{(48 - PW) {1'b0}}, prod_e_m1};

  wire [61:0] credit_prod_m1 = full_ns_m1 * ratio_m1;
  reg [CRW-1:0] credit_m1;
  always @(*) begin
    if (!full_pos_m1 || (ratio_m1 == 32'd0)) begin
      credit_m1 = {CRW{1'b0}};
    end else if (full_sat_m1 || (credit_prod_m1[61:CRW-1] != {(62 - CRW + 1) {1'b0}})) begin
      credit_m1 = CREDIT_CAP;
    end else begin
      credit_m1 = {1'b0, credit_prod_m1[CRW-2:0]};
    end
  end

  // ==========================================================================
  // Stage M2: colour and updates
  // ==========================================================================
  wire [TW-1:0] now_m2 = {time_m2, {FW{1'b0}}};
  wire enabled_m2 = valid_m2 && metered_m2 && cfg_m2[LQ_MTR_CFGB_ENABLE];
  wire coupled_m2 = cfg_m2[LQ_MTR_CFGB_COUPLING];
  wire marked_red_m2 = cfg_m2[LQ_MTR_CFGB_MARKALL] && marked_m2;
  wire arrive_yellow_m2 = cfg_m2[LQ_MTR_CFGB_AWARE] && dei_m2;

  wire conform_c_m2 = !zero_c_m2 && !head_c_m2[47] && (head_c_m2[DW-1:0] >= deficit_c_m2);

  wire [47:0] reduced_e_m2 = {1'b0, deficit_e_m2} - {1'b0, credit_m2};
  wire [DW-1:0] deficit_eff_m2 = !coupled_m2 ? deficit_e_m2 :
                                 reduced_e_m2[47] ? {DW{1'b0}} : reduced_e_m2[DW-1:0];
  wire conform_e_m2 = !zero_e_m2 && !head_e_m2[47] && (head_e_m2[DW-1:0] >= deficit_eff_m2);

  wire green_m2 = enabled_m2 && !marked_red_m2 && !arrive_yellow_m2 && conform_c_m2;
  wire yellow_m2 = enabled_m2 && !marked_red_m2 && !green_m2 && conform_e_m2;
  wire red_m2 = enabled_m2 && !green_m2 && !yellow_m2;
  wire write_c_m2 = green_m2 || (yellow_m2 && coupled_m2);
  wire write_e_m2 = yellow_m2 || (green_m2 && coupled_m2);
  wire set_marked_m2 = red_m2 && cfg_m2[LQ_MTR_CFGB_MARKALL];
  wire drop_m2 = red_m2 || (yellow_m2 && cfg_m2[LQ_MTR_CFGB_DROPY]);

  wire [TW-1:0] tatc_new_m2 = now_m2 + {{(TW - DW) {1'b0}}, deficit_c_m2} +
                              (green_m2 ? {{(TW - PW) {1'b0}}, prod_c_m2} : {TW{1'b0}});
  wire [TW-1:0] tate_new_m2 = now_m2 + {{(TW - DW) {1'b0}}, deficit_eff_m2} +
                              (yellow_m2 ? {{(TW - PW) {1'b0}}, prod_e_m2} : {TW{1'b0}});

  assign ahead_write_c = write_c_m2;
  assign ahead_green   = green_m2;

  // ==========================================================================
  // Sweep
  // ==========================================================================
  // One meter per cycle. A TAT whose top byte lies 65 to 127 steps of
  // 2^24 ns behind the count is more than 2^30 ns behind and not ahead.
  reg [MW-1:0] sweep_idx_q;
  wire [7:0] sweep_gap_c = time_mono[31:24] - tatc_q[sweep_idx_q][47:40];
  wire [7:0] sweep_gap_e = time_mono[31:24] - tate_q[sweep_idx_q][47:40];
  wire sweep_exp_c = (sweep_gap_c >= LQ_MTR_EXPIRE_LO) && (sweep_gap_c <= LQ_MTR_EXPIRE_HI);
  wire sweep_exp_e = (sweep_gap_e >= LQ_MTR_EXPIRE_LO) && (sweep_gap_e <= LQ_MTR_EXPIRE_HI);

  // ==========================================================================
  // Pipeline
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_m1   <= 1'b0;
      valid_m2   <= 1'b0;
      rsp_valid  <= 1'b0;
      rsp_drop   <= 1'b0;
      rsp_de     <= 1'b0;
      rsp_colour <= LQ_COLOUR_NONE;
    end else begin
      valid_m1 <= req_valid;
      valid_m2 <= valid_m1;
      rsp_valid <= valid_m2;
      rsp_drop <= enabled_m2 && drop_m2;
      rsp_de <= yellow_m2 && !drop_m2;
      rsp_colour <= !enabled_m2 ? LQ_COLOUR_NONE : green_m2 ? LQ_COLOUR_GREEN :
                    yellow_m2 ? LQ_COLOUR_YELLOW : LQ_COLOUR_RED;
    end
  end

  always @(posedge clk) begin
    metered_m1     <= req_metered;
    meter_m1       <= req_meter;
    len_m1         <= req_len;
    dei_m1         <= req_dei;
    time_m1        <= time_mono;
    full_pos_m1    <= full_exp_r || full_pos_r;
    full_sat_m1    <= full_exp_r || (full_pos_r && full_r[TW-2]);
    full_ns_m1     <= full_r[FW+:LQ_MTR_DELTA_W];

    metered_m2     <= metered_m1;
    meter_m2       <= meter_m1;
    dei_m2         <= dei_m1;
    time_m2        <= time_m1;
    cfg_m2         <= cfg_m1;
    zero_c_m2      <= zero_c_m1;
    zero_e_m2      <= zero_e_m1;
    prod_c_m2      <= prod_c_m1;
    prod_e_m2      <= prod_e_m1;
    deficit_c_m2   <= deficit_c_m1;
    deficit_e_m2   <= deficit_e_m1;
    head_c_m2      <= head_c_m1;
    head_e_m2      <= head_e_m1;
    credit_m2      <= credit_m1;
    marked_m2      <= marked_q[meter_m1];
    next_green_m2  <= green_m1 + 1'b1;
    next_yellow_m2 <= yellow_m1 + 1'b1;
    next_red_m2    <= red_m1 + 1'b1;
  end

  // ==========================================================================
  // State updates
  // ==========================================================================
  always @(posedge clk) begin
    if (write_c_m2) begin
      tatc_q[meter_m2] <= tatc_new_m2;
    end
    if (write_e_m2) begin
      tate_q[meter_m2] <= tate_new_m2;
    end
  end

  integer m;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expc_q      <= {NM{1'b1}};
      expe_q      <= {NM{1'b1}};
      marked_q    <= {NM{1'b0}};
      sweep_idx_q <= {MW{1'b0}};
      for (m = 0; m < NM; m = m + 1) begin
        cnt_green_q[m]  <= {CW{1'b0}};
        cnt_yellow_q[m] <= {CW{1'b0}};
        cnt_red_q[m]    <= {CW{1'b0}};
      end
    end else begin
      sweep_idx_q <= sweep_idx_q + 1'b1;
      if (sweep_exp_c) begin
        expc_q[sweep_idx_q] <= 1'b1;
      end
      if (sweep_exp_e) begin
        expe_q[sweep_idx_q] <= 1'b1;
      end

      // a commit's write overrides the sweep's verdict on the old TAT
      if (write_c_m2) begin
        expc_q[meter_m2] <= 1'b0;
      end
      if (write_e_m2) begin
        expe_q[meter_m2] <= 1'b0;
      end
      if (set_marked_m2) begin
        marked_q[meter_m2] <= 1'b1;
      end
      if (green_m2) begin
        cnt_green_q[meter_m2] <= next_green_m2;
      end
      if (yellow_m2) begin
        cnt_yellow_q[meter_m2] <= next_yellow_m2;
      end
      if (red_m2) begin
        cnt_red_q[meter_m2] <= next_red_m2;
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

  wire pipe_empty = !req_valid && !valid_m1 && !valid_m2;
  wire wr = rb_req && rb_wr && rb_mapped && !busy;

  reg [CW-1:0] cnt_pick;
  always @(*) begin
    case (cnt_colour_q)
      2'd0:    cnt_pick = green_m1;
      2'd1:    cnt_pick = yellow_m1;
      2'd2:    cnt_pick = red_m1;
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
            cnt_data_q  <= cnt_pick;
            cmd_state_q <= LQ_MCMD_IDLE;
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

  // fields above the meter widths are not stored
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_meter = ^{rb_wdata[31:24]};
  /* verilator lint_on UNUSEDSIGNAL */

endmodule
