// ============================================================================
// lq_psfp.v : stream filter stage and commit-side filter counters
// ============================================================================

module lq_psfp #(
    parameter integer LQ_HAS_PSFP = 1
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [ 63:0] time_sched,
    input  wire [ 31:0] time_mono,
    input  wire         time_step,
    input  wire         in_valid,
    input  wire [335:0] in_rec,
    output reg          out_valid,
    output reg  [335:0] out_rec,
    input  wire         cm_valid,
    input  wire         cm_filtv,
    input  wire [  7:0] cm_filter,
    input  wire         cm_metv,
    input  wire [  7:0] cm_meter,
    input  wire [ 10:0] cm_len,
    input  wire [  4:0] cm_drop,
    input  wire         cm_dei,
    input  wire         cm_late,
    output wire         cm_rsp_valid,
    output wire         cm_rsp_drop,
    output wire         cm_rsp_de,
    output wire         cm_hold,
    input  wire         rb_req,
    input  wire         rb_wr,
    input  wire [ 11:0] rb_addr,
    input  wire [ 31:0] rb_wdata,
    output reg          rb_ack,
    output reg          rb_err,
    output reg  [ 31:0] rb_rdata,
    output wire [ 15:0] irq_evt,
    output wire         init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  // The reduced build has no stream gates to read the time and the step.
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_inputs = ^{time_sched, time_step};
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    if (LQ_HAS_PSFP != 0) begin : g_psfp
      // ======================================================================
      // Filter table: max SDU, meter enable and index, gate and its enable
      // ======================================================================
      localparam integer F_SDU_LSB = 0;
      localparam integer F_METV_BIT = 11;
      localparam integer F_METER_LSB = 12;
      localparam integer F_GATE_LSB = 20;
      localparam integer F_GATEV_BIT = 27;
      localparam integer F_BLOCK_BIT = 28;
      localparam integer FLT_W = 29;

      reg  [LQ_FILTER_W-1:0] flt_addr_q;
      // DATA0 held as {meter, meter enable, max SDU}, DATA1 as
      // {blocked, block on oversize, gate enable, gate}
      reg  [           19:0] flt_data0_q;
      reg  [            9:0] flt_data1_q;
      reg                    flt_pending_q;
      reg                    flt_write_q;
      reg                    flt_read_back_q;
      reg  [ LQ_NFILTER-1:0] block_cfg_q;
      reg  [ LQ_NFILTER-1:0] blocked_q;
      reg  [LQ_FILTER_W-1:0] sweep_q;
      reg                    sweep_done_q;

      wire                   in_strv = in_rec[LQ_PREC_STRV_BIT];
      wire [LQ_FILTER_W-1:0] in_handle = in_rec[LQ_PREC_STRH_LSB+:LQ_PREC_STRH_W];
      wire                   flt_op_go = flt_pending_q && !in_valid && sweep_done_q;

      reg                    ram_en;
      reg                    ram_we;
      reg  [LQ_FILTER_W-1:0] ram_addr;
      reg  [      FLT_W-1:0] ram_wdata;
      wire [      FLT_W-1:0] ram_rdata;

      always @(*) begin
        ram_en    = 1'b0;
        ram_we    = 1'b0;
        ram_addr  = in_handle;
        ram_wdata = {flt_data1_q[8:0], flt_data0_q};
        if (!sweep_done_q) begin
          ram_en    = 1'b1;
          ram_we    = 1'b1;
          ram_addr  = sweep_q;
          ram_wdata = {FLT_W{1'b0}};
        end else if (in_valid && in_strv) begin
          ram_en = 1'b1;
        end else if (flt_op_go) begin
          ram_en   = 1'b1;
          ram_we   = flt_write_q;
          ram_addr = flt_addr_q;
        end
      end

      lq_ram_1p #(
          .DEPTH(LQ_NFILTER),
          .WIDTH(FLT_W)
      ) u_flt_ram (
          .clk  (clk),
          .rst_n(rst_n),
          .en   (ram_en),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(ram_wdata),
          .rdata(ram_rdata)
      );

      // ======================================================================
      // Header stage
      // ======================================================================
      reg                 s1_valid_q;
      reg [LQ_PREC_W-1:0] s1_rec_q;
      reg                 s2_valid_q;
      reg [LQ_PREC_W-1:0] s2_rec_q;
      reg                 s2_drop_none_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_q <= 1'b0;
          s2_valid_q <= 1'b0;
          out_valid  <= 1'b0;
        end else begin
          s1_valid_q <= in_valid;
          s2_valid_q <= s1_valid_q;
          out_valid  <= s2_valid_q;
        end
      end

      wire                   s1_strv = s1_rec_q[LQ_PREC_STRV_BIT];
      wire [LQ_FILTER_W-1:0] s1_filter = s1_rec_q[LQ_PREC_STRH_LSB+:LQ_PREC_STRH_W];
      wire [  LQ_DROP_W-1:0] s1_drop = s1_rec_q[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W];

      reg  [  LQ_PREC_W-1:0] filtered;
      always @(*) begin
        filtered = s1_rec_q;
        filtered[LQ_PREC_FILTV_BIT] = s1_strv;
        filtered[LQ_PREC_FILTER_LSB+:LQ_PREC_FILTER_W] = s1_strv ? s1_filter : {LQ_FILTER_W{1'b0}};
        filtered[LQ_PREC_MAXSDU_LSB+:LQ_PREC_MAXSDU_W] = s1_strv ? ram_rdata[F_SDU_LSB+:LQ_LEN_W] :
                                                                   {LQ_LEN_W{1'b0}};
        filtered[LQ_PREC_METV_BIT] = s1_strv && ram_rdata[F_METV_BIT];
        filtered[LQ_PREC_METER_LSB+:LQ_PREC_METER_W] = s1_strv ? ram_rdata[F_METER_LSB+:LQ_METER_W] :
                                                                 {LQ_METER_W{1'b0}};
        if (s1_strv && blocked_q[s1_filter] && s1_drop == LQ_DROP_NONE) begin
          filtered[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W]   = LQ_DROP_SDU;
          filtered[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = {LQ_PMASK_W{1'b0}};
        end
      end

      // stream gate: a closed gate outranks a blocked filter
      wire                 sg_closed;
      wire                 sg_ipv_valid;
      wire [          2:0] sg_ipv;
      wire                 sg_mapped;
      wire [         31:0] sg_rdata;
      wire                 sg_irq_switch;
      wire                 sg_irq_error;
      wire                 sg_init_done;

      reg  [LQ_PREC_W-1:0] gated;
      always @(*) begin
        gated = s2_rec_q;
        if (sg_closed && s2_drop_none_q) begin
          gated[LQ_PREC_DROP_LSB+:LQ_PREC_DROP_W]   = LQ_DROP_SGATE;
          gated[LQ_PREC_DMASK_LSB+:LQ_PREC_DMASK_W] = {LQ_PMASK_W{1'b0}};
        end
        if (sg_ipv_valid) begin
          gated[LQ_PREC_CLASS_LSB+:LQ_PREC_CLASS_W] = sg_ipv;
        end
      end

      always @(posedge clk) begin
        if (in_valid) begin
          s1_rec_q <= in_rec;
        end
        if (s1_valid_q) begin
          s2_rec_q       <= filtered;
          s2_drop_none_q <= (s1_drop == LQ_DROP_NONE);
        end
        if (s2_valid_q) begin
          out_rec <= gated;
        end
      end

      lq_psfp_sgate u_sgate (
          .clk           (clk),
          .rst_n         (rst_n),
          .time_sched    (time_sched),
          .time_mono     (time_mono),
          .time_step     (time_step),
          .hdr_valid     (in_valid),
          .hdr_stamp     (in_rec[LQ_PREC_STAMP_LSB+LQ_STAMP_MONO_LSB+:LQ_MONO_W]),
          .hdr_gate_valid(s1_valid_q && s1_strv && ram_rdata[F_GATEV_BIT]),
          .hdr_gate      (ram_rdata[F_GATE_LSB+:LQ_SGATE_W]),
          .hdr_drop_none (s1_drop == LQ_DROP_NONE),
          .hdr_closed    (sg_closed),
          .hdr_ipv_valid (sg_ipv_valid),
          .hdr_ipv       (sg_ipv),
          .rb_req        (rb_req),
          .rb_wr         (rb_wr),
          .rb_addr       (rb_addr),
          .rb_wdata      (rb_wdata),
          .reg_mapped    (sg_mapped),
          .reg_rdata     (sg_rdata),
          .irq_switch    (sg_irq_switch),
          .irq_error     (sg_irq_error),
          .init_done     (sg_init_done)
      );

      // ======================================================================
      // Flow meters
      // ======================================================================
      wire        mtr_mapped;
      wire [31:0] mtr_rdata;
      wire        mtr_init_done;
      wire [ 1:0] mtr_colour;

      lq_psfp_meter u_meter (
          .clk        (clk),
          .rst_n      (rst_n),
          .time_mono  (time_mono),
          .req_valid  (cm_valid),
          .req_metered(cm_metv && (cm_drop == LQ_DROP_NONE)),
          .req_meter  (cm_meter),
          .req_len    (cm_len),
          .req_dei    (cm_dei),
          .rsp_valid  (cm_rsp_valid),
          .rsp_drop   (cm_rsp_drop),
          .rsp_de     (cm_rsp_de),
          .rsp_colour (mtr_colour),
          .hold       (cm_hold),
          .rb_req     (rb_req),
          .rb_wr      (rb_wr),
          .rb_addr    (rb_addr),
          .rb_wdata   (rb_wdata),
          .rb_mapped  (mtr_mapped),
          .rb_rdata   (mtr_rdata),
          .init_done  (mtr_init_done)
      );

      /* verilator lint_off UNUSEDSIGNAL */
      wire                         unused_colour = ^mtr_colour;
      /* verilator lint_on UNUSEDSIGNAL */

      // ======================================================================
      // Counters
      // ======================================================================
      wire                         count_lost;
      wire                         cnt_busy;
      wire    [              31:0] cnt_value;
      wire                         cnt_init_done;
      reg     [               2:0] count_kind;
      reg     [               7:0] cnt_addr_q;
      reg     [               2:0] cnt_sel_q;
      wire                         cnt_start;

      // A frame is counted with the meter's verdict, which arrives
      // LQ_PSFP_CM_LAT cycles after its request.
      reg     [LQ_PSFP_CM_LAT-1:0] cnt_valid_q;
      reg     [   LQ_FILTER_W-1:0] cnt_filter_q                [0:LQ_PSFP_CM_LAT-1];
      reg     [     LQ_DROP_W-1:0] cnt_drop_q                  [0:LQ_PSFP_CM_LAT-1];
      reg     [LQ_PSFP_CM_LAT-1:0] cnt_late_q;
      integer                      stage;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cnt_valid_q <= {LQ_PSFP_CM_LAT{1'b0}};
        end else begin
          cnt_valid_q <= {cnt_valid_q[LQ_PSFP_CM_LAT-2:0], cm_valid && cm_filtv};
        end
      end

      always @(posedge clk) begin
        cnt_filter_q[0] <= cm_filter;
        cnt_drop_q[0]   <= cm_drop;
        cnt_late_q      <= {cnt_late_q[LQ_PSFP_CM_LAT-2:0], cm_late};
        for (stage = 1; stage < LQ_PSFP_CM_LAT; stage = stage + 1) begin
          cnt_filter_q[stage] <= cnt_filter_q[stage-1];
          cnt_drop_q[stage]   <= cnt_drop_q[stage-1];
        end
      end

      wire [LQ_DROP_W-1:0] count_drop = cnt_drop_q[LQ_PSFP_CM_LAT-1];
      always @(*) begin
        case (count_drop)
          LQ_DROP_NONE:
          count_kind = cm_rsp_drop ? LQ_FLT_CNT_METER[2:0] :
                       cnt_late_q[LQ_PSFP_CM_LAT-1] ? LQ_FLT_CNT_MATCH[2:0] : LQ_FLT_CNT_PASS[2:0];
          LQ_DROP_SDU: count_kind = LQ_FLT_CNT_SDU[2:0];
          LQ_DROP_SGATE: count_kind = LQ_FLT_CNT_GATE[2:0];
          default: count_kind = LQ_FLT_CNT_MATCH[2:0];
        endcase
      end

      lq_psfp_count u_count (
          .clk       (clk),
          .rst_n     (rst_n),
          .req_valid (cnt_valid_q[LQ_PSFP_CM_LAT-1]),
          .req_filter(cnt_filter_q[LQ_PSFP_CM_LAT-1]),
          .req_kind  (count_kind),
          .req_lost  (count_lost),
          .rd_start  (cnt_start),
          .rd_filter (rb_wdata[7:0]),
          .rd_counter(rb_wdata[10:8]),
          .rd_busy   (cnt_busy),
          .rd_value  (cnt_value),
          .init_done (cnt_init_done)
      );

      // Lost counts are flagged by the bound checker. Reserved data bits are
      // dropped on write.
      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_filter = ^{count_lost, rb_wdata[23:17], rb_wdata[15:11]};
      /* verilator lint_on UNUSEDSIGNAL */

      wire set_block = cm_valid && cm_filtv && (cm_drop == LQ_DROP_SDU) && block_cfg_q[cm_filter];

      reg [LQ_IRQ_W-1:0] irq_bits;
      always @(*) begin
        irq_bits = {LQ_IRQ_W{1'b0}};
        irq_bits[LQ_IRQB_PSFP_DROP] = (cm_valid && cm_filtv &&
                                       (cm_drop == LQ_DROP_SDU || cm_drop == LQ_DROP_SGATE)) ||
                                      (cm_rsp_valid && cm_rsp_drop);
        irq_bits[LQ_IRQB_GATE_SWITCH] = sg_irq_switch;
        irq_bits[LQ_IRQB_GATE_ERROR] = sg_irq_error;
      end
      assign irq_evt   = irq_bits;
      assign init_done = sweep_done_q && cnt_init_done && sg_init_done && mtr_init_done;

      // ======================================================================
      // Register window
      // ======================================================================
      reg        mapped;
      reg [31:0] read_value;
      always @(*) begin
        mapped = 1'b1;
        read_value = 32'd0;
        case (rb_addr)
          LQ_FLT_ADDR[11:0]: read_value = {24'd0, flt_addr_q};
          LQ_FLT_DATA0[11:0]:
          read_value = {flt_data0_q[19:12], 7'd0, flt_data0_q[11], 5'd0, flt_data0_q[10:0]};
          LQ_FLT_DATA1[11:0]: read_value = {21'd0, flt_data1_q[9:7], 1'b0, flt_data1_q[6:0]};
          LQ_FLT_CMD[11:0]: read_value = 32'd0;
          LQ_FLT_STATUS[11:0]: read_value = {31'd0, flt_pending_q || flt_read_back_q || cnt_busy};
          LQ_FLT_CNT_ADDR[11:0]: read_value = {21'd0, cnt_sel_q, cnt_addr_q};
          LQ_FLT_CNT_DATA[11:0]: read_value = cnt_value;
          default: begin
            mapped     = mtr_mapped;
            read_value = mtr_rdata;
          end
        endcase
        if (sg_mapped) begin
          mapped     = 1'b1;
          read_value = sg_rdata;
        end
      end

      wire wr = rb_req && rb_wr && mapped;
      assign cnt_start = wr && (rb_addr == LQ_FLT_CNT_ADDR[11:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flt_addr_q      <= {LQ_FILTER_W{1'b0}};
          flt_data0_q     <= 20'd0;
          flt_data1_q     <= 10'd0;
          flt_pending_q   <= 1'b0;
          flt_write_q     <= 1'b0;
          flt_read_back_q <= 1'b0;
          block_cfg_q     <= {LQ_NFILTER{1'b0}};
          blocked_q       <= {LQ_NFILTER{1'b0}};
          sweep_q         <= {LQ_FILTER_W{1'b0}};
          sweep_done_q    <= 1'b0;
          cnt_addr_q      <= 8'd0;
          cnt_sel_q       <= 3'd0;
          rb_ack          <= 1'b0;
          rb_err          <= 1'b0;
          rb_rdata        <= 32'd0;
        end else begin
          if (!sweep_done_q) begin
            sweep_q      <= sweep_q + 1'b1;
            sweep_done_q <= (sweep_q == {LQ_FILTER_W{1'b1}});
          end

          rb_ack <= rb_req;
          if (rb_req) begin
            rb_err   <= !mapped;
            rb_rdata <= (mapped && !rb_wr) ? read_value : 32'd0;
          end

          if (wr) begin
            case (rb_addr)
              LQ_FLT_ADDR[11:0]: flt_addr_q <= rb_wdata[7:0];
              LQ_FLT_DATA0[11:0]: flt_data0_q <= {rb_wdata[31:24], rb_wdata[16], rb_wdata[10:0]};
              LQ_FLT_DATA1[11:0]: flt_data1_q <= {rb_wdata[10:8], rb_wdata[6:0]};
              LQ_FLT_CNT_ADDR[11:0]: begin
                cnt_addr_q <= rb_wdata[7:0];
                cnt_sel_q  <= rb_wdata[10:8];
              end
              default: ;
            endcase
          end

          // filter operation: the header read has the RAM first
          if (wr && rb_addr == LQ_FLT_CMD[11:0] && !flt_pending_q && !flt_read_back_q) begin
            flt_pending_q <= 1'b1;
            flt_write_q   <= rb_wdata[0];
          end
          if (flt_op_go) begin
            flt_pending_q   <= 1'b0;
            flt_read_back_q <= !flt_write_q;
            if (flt_write_q) begin
              block_cfg_q[flt_addr_q] <= flt_data1_q[8];
              blocked_q[flt_addr_q]   <= flt_data1_q[9];
            end
          end
          if (flt_read_back_q) begin
            flt_read_back_q <= 1'b0;
            flt_data0_q <= ram_rdata[F_METER_LSB+8-1:F_SDU_LSB];
            flt_data1_q <= {
              blocked_q[flt_addr_q],
              ram_rdata[F_BLOCK_BIT],
              ram_rdata[F_GATEV_BIT],
              ram_rdata[F_GATE_LSB+:7]
            };
          end

          // A commit that blocks the filter is applied after a register write
          // in the same cycle.
          if (set_block) begin
            blocked_q[cm_filter] <= 1'b1;
          end
        end
      end

    end else begin : g_bypass
      // ======================================================================
      // Pass-through of the same latency
      // ======================================================================
      reg                 s1_valid_q;
      reg [LQ_PREC_W-1:0] s1_rec_q;
      reg                 s2_valid_q;
      reg [LQ_PREC_W-1:0] s2_rec_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          s1_valid_q <= 1'b0;
          s2_valid_q <= 1'b0;
          out_valid  <= 1'b0;
          rb_ack     <= 1'b0;
          rb_err     <= 1'b0;
          rb_rdata   <= 32'd0;
        end else begin
          s1_valid_q <= in_valid;
          s2_valid_q <= s1_valid_q;
          out_valid  <= s2_valid_q;
          rb_ack     <= rb_req;
          if (rb_req) begin
            rb_err <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (in_valid) begin
          s1_rec_q <= in_rec;
        end
        if (s1_valid_q) begin
          s2_rec_q <= s1_rec_q;
        end
        if (s2_valid_q) begin
          out_rec <= s2_rec_q;
        end
      end

      /* verilator lint_off UNUSEDSIGNAL */
      wire unused_bypass = ^{
        cm_filtv, cm_filter, cm_drop, rb_wr, rb_addr, rb_wdata, time_mono, cm_metv, cm_meter, cm_len,
        cm_dei, cm_late
      };
      /* verilator lint_on UNUSEDSIGNAL */

      // commit answer: no drop, same latency
      reg [LQ_PSFP_CM_LAT-1:0] rsp_pipe_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rsp_pipe_q <= {LQ_PSFP_CM_LAT{1'b0}};
        end else begin
          rsp_pipe_q <= {rsp_pipe_q[LQ_PSFP_CM_LAT-2:0], cm_valid};
        end
      end
      assign cm_rsp_valid = rsp_pipe_q[LQ_PSFP_CM_LAT-1];
      assign cm_rsp_drop  = 1'b0;
      assign cm_rsp_de    = 1'b0;
      assign cm_hold      = 1'b0;

      assign irq_evt      = {LQ_IRQ_W{1'b0}};
      // no table to sweep: ready from the first cycle after reset
      reg ready_q;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ready_q <= 1'b0;
        end else begin
          ready_q <= 1'b1;
        end
      end
      assign init_done = ready_q;
    end
  endgenerate

endmodule
