// ============================================================================
// lq_time.v : time base, stamps, events and register window
// ============================================================================

module lq_time (
    input wire clk,
    input wire rst_n,

    // time bus
    output wire [47:0] time_sec,
    output wire [29:0] time_ns,
    output wire [63:0] time_sched,
    output wire [31:0] time_mono,
    output wire        time_step,
    output wire [63:0] time_step_delta,

    // SFD stamps
    input wire [9:0] rx_sfd,
    input wire [29:0] rx_sfd_lane,
    output wire [9:0] rx_stamp_valid,
    output wire [1099:0] rx_stamp,
    input wire [9:0] tx_sfd,
    input wire [29:0] tx_sfd_lane,
    output wire [9:0] tx_stamp_valid,
    output wire [1099:0] tx_stamp,
    input wire [9:0] tx_up,

    // PTP records
    input wire         rx_ts_valid,
    input wire [  3:0] rx_ts_port,
    input wire [  3:0] rx_ts_msg,
    input wire [ 15:0] rx_ts_seq,
    input wire [109:0] rx_ts_stamp,
    input wire [  9:0] tx_ts_valid,
    input wire [  9:0] tx_ts_ptp,
    input wire [199:0] tx_ts_info,

    // pulse per second and events
    output wire       pps_out,
    input  wire [3:0] evt_in,

    // register bus
    input  wire        rb_req,
    input  wire        rb_wr,
    input  wire [11:0] rb_addr,
    input  wire [31:0] rb_wdata,
    output wire        rb_ack,
    output wire        rb_err,
    output wire [31:0] rb_rdata,
    output wire [15:0] irq_evt
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer NEVT = 4;
  localparam integer ENTRY_W = 82;
  localparam [7:0] ADDEND_NS_RESET = 8'd3;
  localparam [31:0] ADDEND_FRAC_RESET = 32'h00C4CE08;

  // Compensation reset values, ns
  localparam [15:0] COMP_RX_1G_RESET = LQ_TIME_COMP_RX_1G_RESET[15:0];
  localparam [15:0] COMP_TX_1G_RESET = LQ_TIME_COMP_TX_1G_RESET[15:0];
  localparam [15:0] COMP_RX_10G_RESET = LQ_TIME_COMP_RX_10G_RESET[15:0];
  localparam [15:0] COMP_TX_10G_RESET = LQ_TIME_COMP_TX_10G_RESET[15:0];
  localparam [35:0] HALF_NS = 36'd8;

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  reg     [ 7:0] addend_ns_q;
  reg     [31:0] addend_frac_q;
  reg     [47:0] set_sec_q;
  reg     [29:0] set_ns_q;
  reg            set_back_q;
  reg     [31:0] slew_ns_q;
  reg     [15:0] slew_rate_q;
  reg            pps_enable_q;
  reg     [23:0] pps_width_q;
  reg     [15:0] comp_rx_1g_q;
  reg     [15:0] comp_tx_1g_q;
  reg     [15:0] comp_rx_10g_q;
  reg     [15:0] comp_tx_10g_q;
  reg     [ 1:0] evt_ctrl_q                                            [0:NEVT-1];

  wire           do_write = rb_req & rb_wr;
  wire           do_read = rb_req & ~rb_wr;
  wire           cmd_write = do_write & (rb_addr == LQ_TIME_CMD[11:0]);

  integer        k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      addend_ns_q   <= ADDEND_NS_RESET;
      addend_frac_q <= ADDEND_FRAC_RESET;
      set_sec_q     <= 48'd0;
      set_ns_q      <= 30'd0;
      set_back_q    <= 1'b0;
      slew_ns_q     <= 32'd0;
      slew_rate_q   <= 16'd0;
      pps_enable_q  <= 1'b0;
      pps_width_q   <= 24'd0;
      comp_rx_1g_q  <= COMP_RX_1G_RESET;
      comp_tx_1g_q  <= COMP_TX_1G_RESET;
      comp_rx_10g_q <= COMP_RX_10G_RESET;
      comp_tx_10g_q <= COMP_TX_10G_RESET;
      for (k = 0; k < NEVT; k = k + 1) begin
        evt_ctrl_q[k] <= 2'b00;
      end
    end else if (do_write) begin
      case (rb_addr)
        LQ_TIME_ADDEND_NS[11:0]:   addend_ns_q <= rb_wdata[7:0];
        LQ_TIME_ADDEND_FRAC[11:0]: addend_frac_q <= rb_wdata;
        LQ_TIME_SET_SEC_HI[11:0]:  set_sec_q[47:32] <= rb_wdata[15:0];
        LQ_TIME_SET_SEC_LO[11:0]:  set_sec_q[31:0] <= rb_wdata;
        LQ_TIME_SET_NS[11:0]: begin
          set_ns_q   <= rb_wdata[29:0];
          set_back_q <= rb_wdata[31];
        end
        LQ_TIME_SLEW_NS[11:0]:     slew_ns_q <= rb_wdata;
        LQ_TIME_SLEW_RATE[11:0]:   slew_rate_q <= rb_wdata[15:0];
        LQ_TIME_PPS_CTRL[11:0]: begin
          pps_enable_q <= rb_wdata[0];
          pps_width_q  <= rb_wdata[31:8];
        end
        LQ_TIME_COMP_RX_1G[11:0]:  comp_rx_1g_q <= rb_wdata[15:0];
        LQ_TIME_COMP_TX_1G[11:0]:  comp_tx_1g_q <= rb_wdata[15:0];
        LQ_TIME_COMP_RX_10G[11:0]: comp_rx_10g_q <= rb_wdata[15:0];
        LQ_TIME_COMP_TX_10G[11:0]: comp_tx_10g_q <= rb_wdata[15:0];
        default: begin
          for (k = 0; k < NEVT; k = k + 1) begin
            if (rb_addr == LQ_TIME_EVT_BASE[11:0] + k[11:0] * LQ_TIME_EVT_STRIDE[11:0]) begin
              evt_ctrl_q[k] <= rb_wdata[1:0];
            end
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Time base
  // ==========================================================================
  wire [31:0] time_frac;
  wire [40:0] addend_eff;
  wire [47:0] cap_sec;
  wire [29:0] cap_ns;
  wire [63:0] cap_sched;
  wire [31:0] cap_mono;
  wire        step_busy;
  wire        slew_busy;
  wire        pps_evt;
  wire        slew_done_evt;

  lq_time_base u_base (
      .clk            (clk),
      .rst_n          (rst_n),
      .addend_ns      (addend_ns_q),
      .addend_frac    (addend_frac_q),
      .set_sec        (set_sec_q),
      .set_ns         (set_ns_q),
      .set_back       (set_back_q),
      .slew_ns        (slew_ns_q),
      .slew_rate      (slew_rate_q),
      .pps_enable     (pps_enable_q),
      .pps_width      (pps_width_q),
      .cmd_capture    (cmd_write & rb_wdata[0]),
      .cmd_step       (cmd_write & rb_wdata[1] & ~rb_wdata[2]),
      .cmd_set        (cmd_write & rb_wdata[2]),
      .cmd_slew       (cmd_write & rb_wdata[3]),
      .time_sec       (time_sec),
      .time_ns        (time_ns),
      .time_frac      (time_frac),
      .time_sched     (time_sched),
      .time_mono      (time_mono),
      .time_step      (time_step),
      .time_step_delta(time_step_delta),
      .addend_eff     (addend_eff),
      .cap_sec        (cap_sec),
      .cap_ns         (cap_ns),
      .cap_sched      (cap_sched),
      .cap_mono       (cap_mono),
      .step_busy      (step_busy),
      .slew_busy      (slew_busy),
      .pps_out        (pps_out),
      .pps_evt        (pps_evt),
      .slew_done_evt  (slew_done_evt)
  );

  // ==========================================================================
  // SFD stamps
  // ==========================================================================
  // The stamp channels see the time bus one cycle before the edge that
  // samples the SFD pulse, so each move adds the addend back. The moves are
  // registered because the addend and the compensation change rarely.
  wire [12:0] addend_sixteenths = addend_eff[40:28] + {12'd0, addend_eff[27]};
  wire [35:0] addend_move = {23'd0, addend_sixteenths} + HALF_NS;
  reg  [35:0] move_rx_1g_q;
  reg  [35:0] move_tx_1g_q;
  reg  [35:0] move_rx_10g_q;
  reg  [35:0] move_tx_10g_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      move_rx_1g_q  <= HALF_NS;
      move_tx_1g_q  <= HALF_NS;
      move_rx_10g_q <= HALF_NS;
      move_tx_10g_q <= HALF_NS;
    end else begin
      move_rx_1g_q  <= addend_move - {16'd0, comp_rx_1g_q, 4'd0};
      move_tx_1g_q  <= addend_move - {16'd0, comp_tx_1g_q, 4'd0};
      move_rx_10g_q <= addend_move - {16'd0, comp_rx_10g_q, 4'd0};
      move_tx_10g_q <= addend_move - {16'd0, comp_tx_10g_q, 4'd0};
    end
  end

  genvar p;
  generate
    for (p = 0; p < LQ_NETH; p = p + 1) begin : g_sfd
      localparam integer IS_10G = (p >= LQ_PORT_10G0) ? 1 : 0;

      lq_time_sfd #(
          .USE_LANE(IS_10G)
      ) u_rx (
          .clk         (clk),
          .rst_n       (rst_n),
          .sfd         (rx_sfd[p]),
          .lane        (rx_sfd_lane[p*3+:3]),
          .move        ((IS_10G != 0) ? move_rx_10g_q : move_rx_1g_q),
          .time_sec    (time_sec),
          .time_ns     (time_ns),
          .time_frac_hi(time_frac[31:28]),
          .time_mono   (time_mono),
          .stamp_valid (rx_stamp_valid[p]),
          .stamp       (rx_stamp[p*LQ_STAMP_W+:LQ_STAMP_W])
      );

      lq_time_sfd #(
          .USE_LANE(IS_10G)
      ) u_tx (
          .clk         (clk),
          .rst_n       (rst_n),
          .sfd         (tx_sfd[p]),
          .lane        (tx_sfd_lane[p*3+:3]),
          .move        ((IS_10G != 0) ? move_tx_10g_q : move_tx_1g_q),
          .time_sec    (time_sec),
          .time_ns     (time_ns),
          .time_frac_hi(time_frac[31:28]),
          .time_mono   (time_mono),
          .stamp_valid (tx_stamp_valid[p]),
          .stamp       (tx_stamp[p*LQ_STAMP_W+:LQ_STAMP_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Event inputs
  // ==========================================================================
  wire [NEVT-1:0] evt_pop;
  wire [NEVT-1:0] evt_head_valid;
  wire [    31:0] evt_head_sec   [0:NEVT-1];
  wire [    29:0] evt_head_ns    [0:NEVT-1];
  wire [NEVT-1:0] evt_stamped;

  genvar e;
  generate
    for (e = 0; e < NEVT; e = e + 1) begin : g_evt
      lq_time_evt u_evt (
          .clk       (clk),
          .rst_n     (rst_n),
          .evt_in    (evt_in[e]),
          .enable    (evt_ctrl_q[e][0]),
          .falling   (evt_ctrl_q[e][1]),
          .addend_eff(addend_eff),
          .time_sec  (time_sec),
          .time_ns   (time_ns),
          .time_frac (time_frac),
          .pop       (evt_pop[e]),
          .head_valid(evt_head_valid[e]),
          .head_sec  (evt_head_sec[e]),
          .head_ns   (evt_head_ns[e]),
          .stamp_evt (evt_stamped[e])
      );

      assign evt_pop[e] = do_read &
          (rb_addr == LQ_TIME_EVT_BASE[11:0] + e * LQ_TIME_EVT_STRIDE[11:0] + LQ_TIME_EVT_NS[11:0]);
    end
  endgenerate

  // ==========================================================================
  // Timestamp FIFOs
  // ==========================================================================
  wire [LQ_NETH-1:0] tsf_rx_pop;
  wire [LQ_NETH-1:0] tsf_tx_pop;
  wire [LQ_NETH-1:0] tsf_rx_valid;
  wire [LQ_NETH-1:0] tsf_tx_valid;
  wire [ENTRY_W-1:0] tsf_rx_head   [0:LQ_NETH-1];
  wire [ENTRY_W-1:0] tsf_tx_head   [0:LQ_NETH-1];
  wire [LQ_NETH-1:0] tsf_ptp_evt;

  // The FIFOs keep only the low 32 bits of the seconds
  /* verilator lint_off UNUSEDSIGNAL */
  wire [109:0] rx_ts_stamp_used = rx_ts_stamp;
  /* verilator lint_on UNUSEDSIGNAL */

  generate
    for (p = 0; p < LQ_NETH; p = p + 1) begin : g_tsf
      localparam [11:0] TSF_ADDR = LQ_TIME_TSF_BASE[11:0] + p * LQ_TIME_TSF_STRIDE[11:0];

      lq_time_tsf u_tsf (
          .clk           (clk),
          .rst_n         (rst_n),
          .rx_push       (rx_ts_valid & (rx_ts_port == p[3:0])),
          .rx_msg        (rx_ts_msg),
          .rx_seq        (rx_ts_seq),
          .rx_sec        (rx_ts_stamp_used[LQ_STAMP_SEC_LSB+:32]),
          .rx_ns         (rx_ts_stamp_used[LQ_STAMP_NS_LSB+:LQ_NS_W]),
          .tx_up         (tx_up[p]),
          .tx_frame      (tx_ts_valid[p]),
          .tx_ptp        (tx_ts_ptp[p]),
          .tx_info       (tx_ts_info[p*20+:20]),
          .tx_stamp_valid(tx_stamp_valid[p]),
          .tx_sec        (tx_stamp[p*LQ_STAMP_W+LQ_STAMP_SEC_LSB+:32]),
          .tx_ns         (tx_stamp[p*LQ_STAMP_W+LQ_STAMP_NS_LSB+:LQ_NS_W]),
          .rx_pop        (tsf_rx_pop[p]),
          .tx_pop        (tsf_tx_pop[p]),
          .rx_head_valid (tsf_rx_valid[p]),
          .rx_head       (tsf_rx_head[p]),
          .tx_head_valid (tsf_tx_valid[p]),
          .tx_head       (tsf_tx_head[p]),
          .ptp_evt       (tsf_ptp_evt[p])
      );

      assign tsf_rx_pop[p] = do_read & (rb_addr == TSF_ADDR + LQ_TIME_TSF_ID[11:0]);
      assign tsf_tx_pop[p] = do_read &
          (rb_addr == TSF_ADDR + LQ_TIME_TSF_STRIDE2[11:0] + LQ_TIME_TSF_ID[11:0]);
    end
  endgenerate

  // ==========================================================================
  // Register read
  // ==========================================================================
  reg     [31:0] read_data;
  reg            read_err;
  reg     [81:0] tsf_entry;
  reg            tsf_entry_valid;

  integer        j;

  always @(*) begin
    read_data       = 32'd0;
    read_err        = 1'b0;
    tsf_entry       = {ENTRY_W{1'b0}};
    tsf_entry_valid = 1'b0;
    case (rb_addr)
      LQ_TIME_ADDEND_NS[11:0]:    read_data = {24'd0, addend_ns_q};
      LQ_TIME_ADDEND_FRAC[11:0]:  read_data = addend_frac_q;
      LQ_TIME_CMD[11:0]:          read_data = 32'd0;
      LQ_TIME_STATUS[11:0]:       read_data = {30'd0, slew_busy, step_busy};
      LQ_TIME_CAP_SEC_HI[11:0]:   read_data = {16'd0, cap_sec[47:32]};
      LQ_TIME_CAP_SEC_LO[11:0]:   read_data = cap_sec[31:0];
      LQ_TIME_CAP_NS[11:0]:       read_data = {2'b00, cap_ns};
      LQ_TIME_CAP_SCHED_LO[11:0]: read_data = cap_sched[31:0];
      LQ_TIME_CAP_SCHED_HI[11:0]: read_data = cap_sched[63:32];
      LQ_TIME_CAP_MONO[11:0]:     read_data = cap_mono;
      LQ_TIME_SET_SEC_HI[11:0]:   read_data = {16'd0, set_sec_q[47:32]};
      LQ_TIME_SET_SEC_LO[11:0]:   read_data = set_sec_q[31:0];
      LQ_TIME_SET_NS[11:0]:       read_data = {set_back_q, 1'b0, set_ns_q};
      LQ_TIME_SLEW_NS[11:0]:      read_data = slew_ns_q;
      LQ_TIME_SLEW_RATE[11:0]:    read_data = {16'd0, slew_rate_q};
      LQ_TIME_PPS_CTRL[11:0]:     read_data = {pps_width_q, 7'd0, pps_enable_q};
      LQ_TIME_COMP_RX_1G[11:0]:   read_data = {16'd0, comp_rx_1g_q};
      LQ_TIME_COMP_TX_1G[11:0]:   read_data = {16'd0, comp_tx_1g_q};
      LQ_TIME_COMP_RX_10G[11:0]:  read_data = {16'd0, comp_rx_10g_q};
      LQ_TIME_COMP_TX_10G[11:0]:  read_data = {16'd0, comp_tx_10g_q};
      default: begin
        read_err = 1'b1;

        // event windows
        for (j = 0; j < NEVT; j = j + 1) begin
          if (rb_addr == LQ_TIME_EVT_BASE[11:0] + j[11:0] * LQ_TIME_EVT_STRIDE[11:0] + LQ_TIME_EVT_CTRL[11:0]) begin
            read_err  = 1'b0;
            read_data = {30'd0, evt_ctrl_q[j]};
          end
          if (rb_addr == LQ_TIME_EVT_BASE[11:0] + j[11:0] * LQ_TIME_EVT_STRIDE[11:0] + LQ_TIME_EVT_SEC[11:0]) begin
            read_err  = 1'b0;
            read_data = evt_head_valid[j] ? evt_head_sec[j] : 32'd0;
          end
          if (rb_addr == LQ_TIME_EVT_BASE[11:0] + j[11:0] * LQ_TIME_EVT_STRIDE[11:0] + LQ_TIME_EVT_NS[11:0]) begin
            read_err  = 1'b0;
            read_data = evt_head_valid[j] ? {1'b1, 1'b0, evt_head_ns[j]} : 32'd0;
          end
        end

        // timestamp FIFO windows, 0x400 to 0x53F
        for (j = 0; j < LQ_NETH; j = j + 1) begin
          if (rb_addr[11:5] == LQ_TIME_TSF_BASE[11:5] + j[6:0]) begin
            if (rb_addr[4]) begin
              tsf_entry       = tsf_tx_head[j];
              tsf_entry_valid = tsf_tx_valid[j];
            end else begin
              tsf_entry       = tsf_rx_head[j];
              tsf_entry_valid = tsf_rx_valid[j];
            end
            if (rb_addr[3:0] != 4'hC) begin
              read_err = 1'b0;
            end
          end
        end
        if (tsf_entry_valid) begin
          case (rb_addr[3:0])
            LQ_TIME_TSF_SEC[3:0]: read_data = tsf_entry[61:30];
            LQ_TIME_TSF_NS[3:0]:  read_data = {2'b00, tsf_entry[29:0]};
            LQ_TIME_TSF_ID[3:0]:  read_data = {1'b1, 11'd0, tsf_entry[81:62]};
            default:              read_data = 32'd0;
          endcase
        end
      end
    endcase
  end

  reg        ack_q;
  reg        err_q;
  reg [31:0] rdata_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_q   <= 1'b0;
      err_q   <= 1'b0;
      rdata_q <= 32'd0;
    end else begin
      ack_q <= rb_req;
      if (rb_req) begin
        err_q   <= read_err;
        rdata_q <= rb_wr ? 32'd0 : read_data;
      end
    end
  end

  assign rb_ack   = ack_q;
  assign rb_err   = err_q;
  assign rb_rdata = rdata_q;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================
  reg [LQ_IRQ_W-1:0] irq_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= {LQ_IRQ_W{1'b0}};
    end else begin
      irq_q                    <= {LQ_IRQ_W{1'b0}};
      irq_q[LQ_IRQB_TIME_STEP] <= time_step;
      irq_q[LQ_IRQB_EVENT_TS]  <= |evt_stamped;
      irq_q[LQ_IRQB_PTP_TS]    <= |tsf_ptp_evt;
      irq_q[LQ_IRQB_PPS]       <= pps_evt;
      irq_q[LQ_IRQB_SLEW_DONE] <= slew_done_evt;
    end
  end

  assign irq_evt = irq_q;

endmodule
