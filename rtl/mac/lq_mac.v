// ============================================================================
// lq_mac.v : eight GMII and two XGMII MACs with registers
// ============================================================================

module lq_mac (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          core_ready,
    // GMII ports 0 to 7
    input  wire [   7:0] gmii_rx_clk,
    input  wire [   7:0] gmii_rx_rst_n,
    input  wire [  63:0] gmii_rxd,
    input  wire [   7:0] gmii_rx_dv,
    input  wire [   7:0] gmii_rx_er,
    input  wire [   7:0] gmii_tx_clk,
    input  wire [   7:0] gmii_tx_rst_n,
    output wire [  63:0] gmii_txd,
    output wire [   7:0] gmii_tx_en,
    output wire [   7:0] gmii_tx_er,
    // XGMII ports 8 and 9
    input  wire [   1:0] xgmii_rx_clk,
    input  wire [   1:0] xgmii_rx_rst_n,
    input  wire [ 127:0] xgmii_rxd,
    input  wire [  15:0] xgmii_rxc,
    input  wire [   1:0] xgmii_tx_clk,
    input  wire [   1:0] xgmii_tx_rst_n,
    output wire [ 127:0] xgmii_txd,
    output wire [  15:0] xgmii_txc,
    // receive streams
    output wire [   9:0] rx_valid,
    input  wire [   9:0] rx_ready,
    output wire [ 639:0] rx_data,
    output wire [   9:0] rx_sof,
    output wire [   9:0] rx_eof,
    output wire [  39:0] rx_nbytes,
    output wire [  29:0] rx_status,
    output wire [1099:0] rx_stamp,
    output wire [   9:0] rx_sfd,
    output wire [  29:0] rx_sfd_lane,
    input  wire [   9:0] rx_stamp_in_valid,
    input  wire [1099:0] rx_stamp_in,
    // transmit streams
    input  wire [   9:0] tx_valid,
    output wire [   9:0] tx_ready,
    input  wire [ 639:0] tx_data,
    input  wire [   9:0] tx_sof,
    input  wire [   9:0] tx_eof,
    input  wire [  39:0] tx_nbytes,
    input  wire [   9:0] tx_hold,
    input  wire [   9:0] tx_launch,
    output wire [   9:0] tx_sfd,
    output wire [  29:0] tx_sfd_lane,
    output wire [   9:0] tx_up,
    output wire [   9:0] tx_path_up,
    // register bus
    input  wire          rb_req,
    input  wire          rb_wr,
    input  wire [  11:0] rb_addr,
    // verilator lint_off UNUSEDSIGNAL
    // No register is wider than 11 bits
    input  wire [  31:0] rb_wdata,
    // verilator lint_on UNUSEDSIGNAL
    output reg           rb_ack,
    output reg           rb_err,
    output reg  [  31:0] rb_rdata,
    output reg  [  15:0] irq_evt,
    output reg           init_done
);

  `include "lq_defs.vh"
  `include "lq_regs.vh"

  localparam integer RMON_INDEX_W = 5;
  localparam [10:0] MAXLEN_RESET = LQ_MAXLEN_DEF[10:0];
  localparam [1:0] CTRL_RESET = 2'b11;
  localparam integer PORT_SLOTS = 16;

  // ==========================================================================
  // Per-port settings
  // ==========================================================================
  reg  [   LQ_NETH*2-1:0] ctrl_q;
  reg  [  LQ_NETH*11-1:0] maxlen_q;
  wire [     LQ_NETH-1:0] rx_up;
  wire [     LQ_NETH-1:0] tx_domain_up;
  wire [     LQ_NETH-1:0] rmon_rd_ack;
  wire [  LQ_NETH*32-1:0] rmon_rd_data;
  wire [     LQ_NETH-1:0] rmon_done;
  wire [     LQ_NETH-1:0] overflow;
  reg  [     LQ_NETH-1:0] rmon_rd_req;
  wire [RMON_INDEX_W-1:0] rmon_rd_index = rb_addr[RMON_INDEX_W+1:2];

  // ==========================================================================
  // GMII ports
  // ==========================================================================
  genvar port;
  generate
    for (port = 0; port < LQ_NETH; port = port + 1) begin : g_port
      localparam integer IS_1G = (port < LQ_N1G) ? 1 : 0;
      localparam integer X = (port < LQ_N1G) ? 0 : port - LQ_N1G;
      localparam integer G = (port < LQ_N1G) ? port : 0;

      wire        phy_rx_clk;
      wire        phy_rx_rst_n;
      wire [63:0] phy_rxd;
      wire [ 7:0] phy_rxc;
      wire        phy_tx_clk;
      wire        phy_tx_rst_n;
      // verilator lint_off UNUSEDSIGNAL
      // A GMII port drives only the low byte and two control bits
      wire [63:0] phy_txd;
      wire [ 7:0] phy_txc;
      // verilator lint_on UNUSEDSIGNAL

      if (IS_1G != 0) begin : g_gmii_pins
        assign phy_rx_clk       = gmii_rx_clk[G];
        assign phy_rx_rst_n     = gmii_rx_rst_n[G];
        assign phy_rxd          = {56'd0, gmii_rxd[G*8+:8]};
        assign phy_rxc          = {6'd0, gmii_rx_er[G], gmii_rx_dv[G]};
        assign phy_tx_clk       = gmii_tx_clk[G];
        assign phy_tx_rst_n     = gmii_tx_rst_n[G];
        assign gmii_txd[G*8+:8] = phy_txd[7:0];
        assign gmii_tx_en[G]    = phy_txc[0];
        assign gmii_tx_er[G]    = phy_txc[1];
      end else begin : g_xgmii_pins
        assign phy_rx_clk          = xgmii_rx_clk[X];
        assign phy_rx_rst_n        = xgmii_rx_rst_n[X];
        assign phy_rxd             = xgmii_rxd[X*64+:64];
        assign phy_rxc             = xgmii_rxc[X*8+:8];
        assign phy_tx_clk          = xgmii_tx_clk[X];
        assign phy_tx_rst_n        = xgmii_tx_rst_n[X];
        assign xgmii_txd[X*64+:64] = phy_txd;
        assign xgmii_txc[X*8+:8]   = phy_txc;
      end

      lq_mac_port #(
          .KIND(IS_1G != 0 ? LQ_KIND_1G : LQ_KIND_10G)
      ) u_port (
          .clk              (clk),
          .rst_n            (rst_n),
          .core_ready       (core_ready),
          .phy_rx_clk       (phy_rx_clk),
          .phy_rx_rst_n     (phy_rx_rst_n),
          .phy_rxd          (phy_rxd),
          .phy_rxc          (phy_rxc),
          .phy_tx_clk       (phy_tx_clk),
          .phy_tx_rst_n     (phy_tx_rst_n),
          .phy_txd          (phy_txd),
          .phy_txc          (phy_txc),
          .rx_enable        (ctrl_q[port*2]),
          .tx_enable        (ctrl_q[port*2+1]),
          .maxlen           (maxlen_q[port*11+:11]),
          .rx_valid         (rx_valid[port]),
          .rx_ready         (rx_ready[port]),
          .rx_data          (rx_data[port*LQ_WORD_W+:LQ_WORD_W]),
          .rx_sof           (rx_sof[port]),
          .rx_eof           (rx_eof[port]),
          .rx_nbytes        (rx_nbytes[port*LQ_NBYTES_W+:LQ_NBYTES_W]),
          .rx_status        (rx_status[port*LQ_RXST_W+:LQ_RXST_W]),
          .rx_stamp         (rx_stamp[port*LQ_STAMP_W+:LQ_STAMP_W]),
          .rx_sfd           (rx_sfd[port]),
          .rx_sfd_lane      (rx_sfd_lane[port*3+:3]),
          .rx_stamp_in_valid(rx_stamp_in_valid[port]),
          .rx_stamp_in      (rx_stamp_in[port*LQ_STAMP_W+:LQ_STAMP_W]),
          .tx_valid         (tx_valid[port]),
          .tx_ready         (tx_ready[port]),
          .tx_data          (tx_data[port*LQ_WORD_W+:LQ_WORD_W]),
          .tx_sof           (tx_sof[port]),
          .tx_eof           (tx_eof[port]),
          .tx_nbytes        (tx_nbytes[port*LQ_NBYTES_W+:LQ_NBYTES_W]),
          .tx_hold          (tx_hold[port]),
          .tx_launch        (tx_launch[port]),
          .tx_sfd           (tx_sfd[port]),
          .tx_sfd_lane      (tx_sfd_lane[port*3+:3]),
          .rx_up            (rx_up[port]),
          .tx_up            (tx_domain_up[port]),
          .rmon_rd_req      (rmon_rd_req[port]),
          .rmon_rd_index    (rmon_rd_index),
          .rmon_rd_ack      (rmon_rd_ack[port]),
          .rmon_rd_data     (rmon_rd_data[port*32+:32]),
          .rmon_done        (rmon_done[port]),
          .overflow         (overflow[port])
      );
    end
  endgenerate

  // A disabled transmit, or one before init done, takes no new frame, so the
  // core sees the port as down and its queues hold their frames. The
  // transmit path stays up while only the enable is clear, because the
  // frames already in the crossing still need their launches and stamps.
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < LQ_NETH; bit_index = bit_index + 1) begin : g_tx_up
      assign tx_up[bit_index]      = tx_domain_up[bit_index] & ctrl_q[bit_index*2+1] & core_ready;
      assign tx_path_up[bit_index] = tx_domain_up[bit_index] & core_ready;
    end
  endgenerate

  // ==========================================================================
  // Register window
  // ==========================================================================
  wire [              3:0] rb_port = rb_addr[11:8];
  wire [              7:0] rb_offset = rb_addr[7:0];
  wire                     port_valid = (rb_port < LQ_NETH[3:0]) && (rb_addr[1:0] == 2'b00);
  wire                     is_ctrl = (rb_offset == LQ_MAC_CTRL[7:0]);
  wire                     is_maxlen = (rb_offset == LQ_MAC_MAXLEN[7:0]);
  wire                     is_status = (rb_offset == LQ_MAC_STATUS[7:0]);
  wire                     is_rmon = (rb_offset >= LQ_MAC_RMON[7:0]);
  wire                     rmon_read = rb_req && port_valid && is_rmon && !rb_wr;
  wire [             31:0] rmon_data_selected;

  // The 4-bit port field can name ports 10 to 15, so every read vector is
  // padded with zeros to 16 ports to keep its reads inside the vector.
  wire [ PORT_SLOTS*2-1:0] ctrl_slots = {{((PORT_SLOTS - LQ_NETH) * 2) {1'b0}}, ctrl_q};
  wire [PORT_SLOTS*11-1:0] maxlen_slots = {{((PORT_SLOTS - LQ_NETH) * 11) {1'b0}}, maxlen_q};
  wire [   PORT_SLOTS-1:0] rx_up_slots = {{(PORT_SLOTS - LQ_NETH) {1'b0}}, rx_up};
  wire [   PORT_SLOTS-1:0] tx_up_slots = {{(PORT_SLOTS - LQ_NETH) {1'b0}}, tx_domain_up};
  wire [PORT_SLOTS*32-1:0] rmon_slots = {{((PORT_SLOTS - LQ_NETH) * 32) {1'b0}}, rmon_rd_data};

  assign rmon_data_selected = rmon_slots[rb_port*32+:32];

  integer index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_q      <= {LQ_NETH{CTRL_RESET}};
      maxlen_q    <= {LQ_NETH{MAXLEN_RESET}};
      rmon_rd_req <= {LQ_NETH{1'b0}};
      rb_ack      <= 1'b0;
      rb_err      <= 1'b0;
      rb_rdata    <= {LQ_RB_DATA_W{1'b0}};
    end else begin
      rb_ack      <= 1'b0;
      rb_err      <= 1'b0;
      rmon_rd_req <= {LQ_NETH{1'b0}};

      if (rmon_read) begin
        for (index = 0; index < LQ_NETH; index = index + 1) begin
          rmon_rd_req[index] <= (rb_port == index[3:0]);
        end
      end else if (rb_req) begin
        rb_ack   <= 1'b1;
        rb_rdata <= {LQ_RB_DATA_W{1'b0}};
        if (!port_valid || !(is_ctrl || is_maxlen || is_status || is_rmon)) begin
          rb_err <= 1'b1;
        end else if (is_ctrl) begin
          if (rb_wr) begin
            ctrl_q[rb_port*2+:2] <= rb_wdata[1:0];
          end
          rb_rdata[1:0] <= ctrl_slots[rb_port*2+:2];
        end else if (is_maxlen) begin
          if (rb_wr) begin
            maxlen_q[rb_port*11+:11] <= rb_wdata[10:0];
          end
          rb_rdata[10:0] <= maxlen_slots[rb_port*11+:11];
        end else if (is_status) begin
          rb_rdata[1:0] <= {tx_up_slots[rb_port], rx_up_slots[rb_port]};
        end
      end

      if (|rmon_rd_ack) begin
        rb_ack   <= 1'b1;
        rb_rdata <= rmon_data_selected;
      end
    end
  end

  // ==========================================================================
  // Causes and initialization
  // ==========================================================================
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_evt   <= {LQ_IRQ_W{1'b0}};
      init_done <= 1'b0;
    end else begin
      irq_evt                      <= {LQ_IRQ_W{1'b0}};
      irq_evt[LQ_IRQB_RX_OVERFLOW] <= |overflow;
      init_done                    <= &rmon_done;
    end
  end

endmodule
